# Ikaite-RC

Ikaite-RC is a two-port flit-mode root complex. Each port has eight lanes at 25.6 Gb/s behind a
PIPE-style interface and carries 256-byte flits with CRC-64 and three interleaved Reed-Solomon
codewords. The ports sit between one AXI4 host slave, two AXI4 DMA masters and an APB4 register
port, all on one 400 MHz clock.

```
                 +-----------------------------------------------------------------+
  APB4 --------->| registers                                                       |
                 |                                                                 |
  AXI4 host ---->| host bridge --+--> port 0: ordering queues, tag tracker,       |<--> PIPE 0
  slave          |               |           receive checker, credit manager,     |
                 |               |           flit packer and receiver, replay,    |
                 |               |           link training, error unit   -------->|---> AXI4 DMA 0
                 |               +--> port 1: (same)                    -------->|---> AXI4 DMA 1
                 |                                                                 |<--> PIPE 1
                 +-----------------------------------------------------------------+
```

## Features

These work in simulation at the top level, over the testbench's link partner model, on both ports
at once (`make test`).

- Host MMIO writes split at the maximum payload size, at 4 KB and wherever the write strobes leave a
  gap, configuration reads and writes, host reads split at the maximum read request size with up to
  64 outstanding and 256 tags per port, R in issue order per port and B in per-ID order.
- Partner DMA writes, reads with completion assembly, and MSIs that wait for earlier writes, with a
  write-fence mode for fabrics that do not order same-ID writes.
- The ordering table with relaxed and ID-based ordering, in both directions.
- Flits with CRC-64 and three interleaved RS(255,253) codewords that correct any error within three
  consecutive bytes, TLPs spanning flits, NOP flits carrying acks and credits.
- Selective replay with the 32-flit hold buffer, falling back to go-back-N, and the ack and NAK
  timers. The replay protocol is model-checked (`make model`) and its sequence and ack logic is
  proved at 3-bit sequence numbers (`make formal`).
- Credits per class with overflow detection and a starvation timer that also covers a full replay
  window.
- Link training, recovery after a programmable run of uncorrectable flits, disable and surprise link
  down, including a partner that retrains from detect during recovery.
- Containment of each error of use case 2, with the first failing header logged, every outstanding
  AXI transaction of the port answered, release after quiesce and retraining.
- The lite build (`rtl/ikr_lite.f`, top `ikr_top_lite`) without FEC and selective replay.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Posted write payload share, link to host, both ports, 8-flit and 100-flit round trip | 89.3 to 89.4% | 85% | `make test ONLY='^perf_writes_rt(8\|100)$'` |
| Posted write payload share, host to link, both ports at once | 49.5 to 49.6% | 85% | `make test ONLY='^perf_writes_rt(8\|100)$'` |
| Posted write payload share with 1 flit in 100 uncorrectable, 8-flit round trip, link to host | 88.3 to 88.5% | 84% | `make test ONLY='^perf_writes_rt8_noisy$'` |
| The same at the 100-flit round trip, link to host | 39.3 to 41.0% | reported only | `make test ONLY='^perf_writes_rt100_noisy$'` |
| Idle-link posted write, AXI accept to first PIPE beat | 21 cycles | 48 | `make test ONLY='^perf_latency$'` |
| Idle-link posted write, last received PIPE beat to AXI AW | 14 cycles | 40 | `make test ONLY='^perf_latency$'` |
| Last outstanding response after containment | at most 1,271 cycles | 2,000 | `make test ONLY='^err_'` |
| The same with 32 reads and 512 beats outstanding on the port | 705 cycles | 2,000 | `make test ONLY='^review_contain_full_read_budget$'` |
| Other port's throughput during containment | at least 99.3% | 95% | `make test ONLY='^err_'` |
| RTL line and branch coverage, procedural code, all passing tests | 98.6% and 98.1% | 90% | `make coverage` |
| Mutants killed, of 30 | 28, one proved equivalent, one waived | every row killed, proved or waived (at most two) | `make mutants` |
| Replay proofs at 3-bit sequence numbers | all proved, unbounded | | `make formal` |
| Full design, slow corner, worst setup slack after fan-out buffering | +209.6 ps in port 1's tag tracker, no failing endpoint of 224,700 | no negative slack | `make synth` |
| The same by the synthesis estimate with wires and clock tree | +8 ps, from the host slave's read decode to its response port | no negative slack | `make synth` |
| Full design size | 840,203 cells, 141,999 registers, 256,505 um², 680 macros | | `make synth` |
| Synthesized netlist started from X, control outputs known after reset | all known in each of 201 cycles checked, 825 output bits of data still unknown at the end of reset | every one known | `make gate-reset` |
| Synthesized netlist, top-level test `traffic_host`, seed 21 | passes, 3.4 minutes and 3.3 GB | passes | `make gate-traffic` |

Each test prints its figures as `MEASURE` lines in its log under `build/tests/`. The synthesis
figures are for the RTL of this revision, and `syn/README.rst` gives the sizes by unit, the earlier
runs and the layout results.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog sources, the `ikr_default.f` and `ikr_lite.f` file lists, lint waivers |
| `dv/` | testbench, reference model and link partner, unit testbenches, test list, mutant table, scripts, test inputs |
| `doc/` | specification (reStructuredText), starting at `doc/interface.rst`, with the design review and test plan |
| `formal/` | proofs of the replay sequence and ack logic |
| `model/` | Murphi models of the replay protocol |
| `sw/` | C register header |
| `syn/` | constraints and layout settings |
| `tools/` | the vendor tool commands and versions, see `tools/README.rst` |

## Test command

```
make ci
```

This runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (the synthesis tool's
elaboration check for latches, loops, undriven and multiply driven nets on both builds), `test` (every
unit and top-level test in `dv/tests/list.txt`, fixed seeds, both builds and three runs from a random
start state), `formal` (the replay proofs and their checkers in simulation) and `mutants` (the thirty
deliberate test bugs of `dv/mutants/table.tsv`). Outside CI, `make coverage` measures line, branch
and covergroup coverage under Verilator, `make model` runs the replay protocol models, `make synth`
synthesizes and times the full design, `make gate-reset` and `make gate-traffic` run its netlist in
the simulator, and `make pnr` lays out one unit. Which tool runs each step is in `tools/README.rst`.

## Known issues

| Item | Reason |
| --- | --- |
| Host-to-link payload share with both ports busy is about 50%, not 85% | All host writes enter through the one 512-bit slave, whose W channel carries 64 bytes a cycle. Both ports at 85% would need 108.8. The bridge shares W evenly, so each port gets half. This is a limit of the fixed interfaces (design review, case 10). |
| 84% with errors is not reached at the 100-flit round trip | At that round trip every uncorrectable flit overruns the 32-flit hold buffer and the sender stalls at 128 unacked. The customer's buffer sizes bound it near 50% (design review, case 12). |
| Coverage is not part of CI | One `make coverage` run took 58 minutes on a shared 8-core machine, mostly compiling the testbench twice under Verilator, which is over the half-hour CI aim. In that run `fec_single_byte` in the lite build hit the 1,800 s limit under Verilator (it passes in the simulator), and the covergroups had not been added yet, so no bin figures have been measured. |
| Coverage figures count procedural code only | Verilator counts no line outside procedural blocks, so continuous assignments and instance-only files are not in the 98.6%. |
| `make pnr` passes for the credit manager only | The replay engine's layout stops with router violations at the register-file macro pins and with hold repair at its buffer limit on paths from the block's ports (see `syn/README.rst`). A register stage in front of the hold buffer was tried for the hold paths and taken out again, because it turned two passing tests into failures whose cause was not found. No other unit has been laid out, and no routed netlist has been simulated from X. |
| Slew limits are left to layout | Fan-out buffering before placement breaks only fan-out, so a gate that drives a heavy load, such as the address pins of several macros, keeps a slew of up to 2.5 ns in `make synth` (2,987 pins over the 250 ps limit, 678 of them macro pins). The tag tracker's state table address is one of them, and its path still has 209.6 ps of slack. Setup timing of the full design is met, with 8 ps to spare in the synthesis estimate (see `syn/README.rst`). |
| `reset_presetn` fails on seed 701 | Port 1's scoreboard waits for a CfgWr that never arrives, the signature of the scoreboard fault that expects requests refused after presetn. It fails the same way on the RTL before this revision's timing changes. It is listed as a known issue in `dv/tests/list.txt`. |
| `err_cpl_timeout` fails on seed 401, and in the lite build on seed 703 | Only the admission timeout is raised, not ErrCplTimeout. Both fail the same way on the RTL before this revision's timing changes, and the cause is not found yet. It is listed as a known issue in `dv/tests/list.txt`. |
| One mutant waived | M17 changes only a reset value that is overwritten before any use; its equivalence proof did not finish (see `dv/mutants/waivers.txt`). |
| Credit overflow is seen late while the receive queues are stalled | The check runs when a TLP reaches the receive checker, so a partner that overflows while the DMA master is held off is flagged only once AXI moves again. |
| The Murphi pipeline model has no transmit side | The replay message model covers the transmitter at message level; resend requests and replay-buffer accesses are not modelled cycle by cycle (see `doc/replay.rst`). |
| Few seeds per test | Most tests run on one fixed seed. Small timing changes in the receive path twice turned passing tests into failures (a handshake assertion stricter than the arbiter's rule, and a release held for ever by a completion cut by the link loss, both fixed), so runs over more seeds would likely find more. |
