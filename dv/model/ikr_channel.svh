// One direction of the lane bundle: latency in flits and byte errors

class ikr_channel;
  typedef struct {
    ikr_flit_t flit;
    longint unsigned due;
  } entry_t;

  // What the sender put on the wire, for the slot monitor
  typedef struct {
    ikr_link_control_t control;
    bit uncorrectable;
    int cause;
  } record_t;

  string name;
  bit fec_enable = 1'b1;

  // Knobs, per 10,000 flits except where named
  int unsigned latency_flits = 8;
  int unsigned correctable_rate = 0;  // one to three consecutive bytes
  int unsigned uncorrectable_rate = 0;  // four to sixteen consecutive bytes
  int unsigned burst_rate = 0;  // a run of uncorrectable flits
  int unsigned burst_flits_max = 4;
  bit stuck_off = 1'b0;  // drop every flit, as a cut cable

  // Counters
  int unsigned flits;
  int unsigned corrected_flits;
  int unsigned uncorrectable_flits;
  int unsigned dropped_flits;

  entry_t pipeline[$];
  int unsigned burst_left;

  // Kept only while a monitor drains them
  bit keep_records = 1'b0;
  record_t records[$];

  function new(string name);
    this.name = name;
  endfunction

  // Error rate of about one uncorrectable flit in 100, with correctable noise and bursts
  function void set_noisy();
    correctable_rate = 500;
    uncorrectable_rate = 80;
    burst_rate = 5;
    burst_flits_max = 4;
  endfunction

  function void set_clean();
    correctable_rate = 0;
    uncorrectable_rate = 0;
    burst_rate = 0;
    burst_left = 0;
  endfunction

  function void corrupt_run(ref ikr_flit_t flit, input int unsigned first,
                            input int unsigned count);
    for (int unsigned i = first; i < first + count && i < FlitBytes; i++)
    flit[i] ^= 8'($urandom_range(255, 1));
  endfunction

  function void inject(ref ikr_flit_t flit);
    int unsigned draw;
    draw = $urandom_range(9999);
    if (burst_left == 0 && $urandom_range(9999) < burst_rate)
      burst_left = $urandom_range(burst_flits_max, 2);
    if (burst_left != 0) begin
      burst_left--;
      corrupt_run(flit, $urandom_range(FlitBytes - 20), $urandom_range(16, 4));
      uncorrectable_flits++;
    end else if (draw < uncorrectable_rate) begin
      corrupt_run(flit, $urandom_range(FlitBytes - 20), $urandom_range(16, 4));
      uncorrectable_flits++;
    end else if (draw < uncorrectable_rate + correctable_rate) begin
      // Without FEC a byte error is caught by the CRC alone
      corrupt_run(flit, $urandom_range(FlitBytes - 3), $urandom_range(3, 1));
      if (fec_enable) corrected_flits++;
      else uncorrectable_flits++;
    end
  endfunction

  // The cause is the sender's own reason for the flit, kept with its record
  function void push(ikr_flit_t flit, longint unsigned now, int cause = 0);
    entry_t entry;
    int unsigned lost_before;
    flits++;
    if (stuck_off) begin
      dropped_flits++;
      return;
    end
    entry.flit  = flit;
    lost_before = uncorrectable_flits;
    inject(entry.flit);
    if (keep_records)
      records.push_back('{control: ikr_flit_codec::get_control(flit),
                        uncorrectable: uncorrectable_flits != lost_before, cause: cause});
    entry.due = now + FlitBeats * latency_flits;
    pipeline.push_back(entry);
  endfunction

  function bit pop(longint unsigned now, output ikr_flit_t flit);
    if (pipeline.size() == 0 || pipeline[0].due > now) return 1'b0;
    flit = pipeline[0].flit;
    void'(pipeline.pop_front());
    return 1'b1;
  endfunction

  function void flush();
    pipeline.delete();
    burst_left = 0;
  endfunction
endclass
