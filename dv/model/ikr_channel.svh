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

  // Deliberate loss of one payload flit: its first copy and then its resends, as a test asks
  int unsigned lose_copies;
  bit losing;
  bit [SeqWidth-1:0] lose_sequence;
  int unsigned deliberate_losses;
  longint unsigned deliberate_loss_cycles[$];
  bit [SeqWidth-1:0] newest;  // newest payload sequence the sender has put on the wire
  bit newest_valid;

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

  // Lose the next new payload flit and the next copies - 1 resends of it. Under steady traffic
  // the second copy is its selective resend and the third the go-back resend that follows the
  // full hold buffer.
  function void lose_flit(int unsigned copies);
    lose_copies = copies;
    losing = 0;
  endfunction

  // A payload flit not ahead of the newest one is a resend. A NOP carries the next sequence, so it
  // also shows a new flit that was lost before the tracking saw it.
  function bit resend(const ref ikr_flit_t flit);
    ikr_link_control_t control = ikr_flit_codec::get_control(flit);
    bit [SeqWidth-1:0] step;
    if (control.flit_type == FlitTraining) begin
      if (flit[3][7]) newest_valid = 0;  // training from detect starts the sequence again
      return 0;
    end
    if (control.flit_type == FlitNop) begin
      step = control.sequence_number - 1 - newest;
      if (newest_valid && step != 0 && step < 128) newest = control.sequence_number - 1;
      return 0;
    end
    if (control.flit_type != FlitPayload) return 0;
    step = control.sequence_number - newest;
    if (!newest_valid || (step != 0 && step < 128)) begin
      newest = control.sequence_number;
      newest_valid = 1;
      return 0;
    end
    return 1;
  endfunction

  function bit deliberate_loss(const ref ikr_flit_t flit, input bit resent);
    ikr_link_control_t control = ikr_flit_codec::get_control(flit);
    if (lose_copies == 0 || control.flit_type != FlitPayload) return 0;
    if (!losing && !resent) begin
      losing = 1;
      lose_sequence = control.sequence_number;
    end else if (!(losing && resent && control.sequence_number == lose_sequence)) return 0;
    lose_copies--;
    if (lose_copies == 0) losing = 0;
    return 1;
  endfunction

  // Corrupt until the FEC and CRC cannot save the flit
  function void corrupt_whole(ref ikr_flit_t flit);
    ikr_flit_t copy;
    ikr_codeword_status_e status[FecCodewords];
    do begin
      corrupt_run(flit, $urandom_range(FlitBytes - 17), 16);
      copy = flit;
    end while (ikr_flit_codec::decode(
        copy, fec_enable, status
    ));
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
    if (deliberate_loss(flit, resend(flit))) begin
      corrupt_whole(entry.flit);
      uncorrectable_flits++;
      deliberate_losses++;
      deliberate_loss_cycles.push_back(now);
    end else inject(entry.flit);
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
