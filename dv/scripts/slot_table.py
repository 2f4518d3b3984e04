#!/usr/bin/env python3
"""Share, slot causes and events of every measured port in performance test logs, as a table."""
import argparse
import re
import sys

CAUSES = ["new", "selective", "go_back", "unowed", "nop_window_full", "nop_blocked",
          "nop_filling", "nop_idle", "no_flit"]
EVENTS = ["uncorrectable", "lost_naks", "lost_resends", "go_backs", "go_back_naks", "recoveries"]
HEADER = ["run", "test", "seed", "port", "share", "target", "dir"] + CAUSES + EVENTS


def pairs(text):
    words = text.split()
    return dict(zip(words[0::2], words[1::2]))


def rows_of(path, run_label):
    test = seed = None
    match = re.search(r"(perf_\w+?)_default_(\d+)\.log$", path)
    if match:
        test, seed = match.group(1), match.group(2)
    measures, slots, events = {}, {}, {}
    with open(path, errors="replace") as handle:
        for line in handle:
            words = line.split()
            if line.startswith("MEASURE ") and len(words) >= 5:
                measures[words[1]] = (words[2], words[4])
            elif line.startswith("SLOTS ") and len(words) >= 3:
                slots[(words[1], words[2])] = pairs(" ".join(words[3:]))
            elif line.startswith("EVENTS ") and len(words) >= 3:
                events[(words[1], words[2])] = pairs(" ".join(words[3:]))
    rows = []
    for figure, (share, target) in measures.items():
        if "payload_share" not in figure:
            continue
        # The share's own direction: tx figures count host to link, rx figures link to host
        direction = figure.split("_")[0]
        port = figure.rsplit("port", 1)[1]
        slot = slots.get((figure, direction))
        event = events.get((figure, direction))
        if slot is None or event is None:
            print(f"{path}: {figure} has no SLOTS or EVENTS line for {direction}", file=sys.stderr)
            slot, event = {}, {}
        rows.append([run_label, test, seed, port, share, target, direction] +
                    [slot.get(c, "missing") for c in CAUSES] +
                    [event.get(e, "missing") for e in EVENTS])
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--label", required=True, help="name of the run in the first column")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()
    rows = []
    for path in args.logs:
        rows += rows_of(path, args.label)
    missing = sum(1 for row in rows if "missing" in row)
    rows.sort(key=lambda r: (r[1] or "", int(r[2] or 0), r[3]))
    print(" ".join(HEADER))
    for row in rows:
        print(" ".join(str(v) for v in row))
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
