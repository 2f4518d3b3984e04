// One direction of the link: a flit stage with its faults, then eight lanes delayed cycle by cycle

typedef enum int {
  LaneGood,
  LaneIdle,
  LaneUnlocked,
  LaneGarbage,
  LaneNoisy
} ikr_lane_fault_e;

// What a transmitter puts on the lanes in one cycle; serial names a flit the tap took
typedef struct {
  bit [BeatWidth-1:0] data;
  bit data_valid;
  bit start_flit;
  int unsigned serial;
} ikr_lane_cycle_t;

function automatic ikr_lane_cycle_t ikr_lane_idle();
  ikr_lane_cycle_t idle;
  idle.data = '0;
  idle.data_valid = 0;
  idle.start_flit = 0;
  idle.serial = 0;
  return idle;
endfunction

// What the receiver sees in one cycle
typedef struct {
  bit [BeatWidth-1:0] data;
  bit data_valid;
  bit start_flit;
  bit [LaneCount-1:0] valid;
  bit [LaneCount-1:0] elec_idle;
  bit active;  // the transmitter is out of reset and electrical idle
  int unsigned serial;
} ikr_lane_view_t;

// A test's view of every flit as it leaves the flit stage, which it may damage there. Toward the
// partner that is its arrival, toward the design its entry into the partner's lanes.
virtual class ikr_flit_arrival;
  pure virtual function void arrive(ref ikr_flit_t flit, input longint unsigned now);
endclass

class ikr_channel;
  typedef struct {
    ikr_flit_t flit;
    longint unsigned due;
    int unsigned serial;
  } entry_t;

  // What the sender put on the wire, for the slot monitor
  typedef struct {
    ikr_link_control_t control;
    bit uncorrectable;
    int cause;
  } record_t;

  // Flits wait this long in the flit stage, so that a wire tap sees each of them for a cycle. The
  // lanes take the rest of the latency.
  localparam int unsigned FlitDwell = 2;

  string name;
  bit fec_enable = 1'b1;

  // Knobs, per 10,000 flits except where named
  int unsigned latency_flits = 8;  // flit times at x8, four cycles each, at every width
  int unsigned correctable_rate = 0;  // one to three consecutive bytes
  int unsigned uncorrectable_rate = 0;  // four to sixteen consecutive bytes
  int unsigned burst_rate = 0;  // a run of uncorrectable flits
  int unsigned burst_flits_max = 4;
  bit stuck_off = 1'b0;  // drop every flit, as a cut cable
  bit lose_link_flits = 1'b0;  // every payload and NOP flit uncorrectable, training flits intact
  int unsigned lock_cycles = 16;
  ikr_lane_mask_t lanes_present = '1;  // a lane without a wire acts as electrical idle

  // Lane faults
  ikr_lane_fault_e lane_fault[LaneCount];
  int unsigned bit_error_ppm[LaneCount];
  int unsigned lane_burst_rate[LaneCount];  // per 10,000 cycles
  int unsigned lane_burst_bytes[LaneCount];
  int unsigned lane_burst_left[LaneCount];
  longint unsigned next_bit_error[LaneCount];  // bits of the lane until its next noise error
  int unsigned lock_count[LaneCount];
  int unsigned corrupted_bytes[LaneCount];

  // Counters
  int unsigned flits;
  int unsigned corrected_flits;
  int unsigned uncorrectable_flits;
  int unsigned dropped_flits;

  entry_t pipeline[$];
  ikr_lane_cycle_t in_flight[$];
  int unsigned burst_left;

  // Transmit tap: flits as the design sent them, so that flit faults act where they always did
  bit [BeatWidth-1:0] tap_cycles[$];
  bit tap_open;
  int unsigned tap_serial;
  int unsigned next_serial;
  ikr_flit_t sent_flits[int unsigned];
  int unsigned sent_serials[$];
  int unsigned damaged_flits;

  // Deliberate loss of one payload flit: its first copy and then its resends, as a test asks
  int unsigned lose_copies;
  bit losing;
  bit [SeqWidth-1:0] lose_sequence;
  int unsigned deliberate_losses;
  int unsigned link_flits_lost;
  longint unsigned deliberate_loss_cycles[$];
  bit [SeqWidth-1:0] newest;  // newest payload sequence the sender has put on the wire
  bit newest_valid;

  ikr_flit_arrival arrival;

  // Kept only while a monitor drains them
  bit keep_records = 1'b0;
  record_t records[$];

  function new(string name);
    this.name = name;
    foreach (lane_fault[lane]) lane_fault[lane] = LaneGood;
  endfunction

  function int unsigned latency_cycles();
    return FlitBeats * latency_flits;
  endfunction

  // Error rate of about one uncorrectable flit in 100, with correctable noise and bursts
  function void set_noisy();
    correctable_rate = 500;
    uncorrectable_rate = 80;
    burst_rate = 5;
    burst_flits_max = 4;
  endfunction

  // Use case 1 losses without FEC: one flit in 100 uncorrectable, nothing correctable and no
  // bursts. A build without FEC loses every flit set_noisy damages, about 6 in 100.
  function void set_lossy();
    correctable_rate = 0;
    uncorrectable_rate = 100;
    burst_rate = 0;
    burst_left = 0;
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

  function bit link_flit(const ref ikr_flit_t flit);
    ikr_link_control_t control = ikr_flit_codec::get_control(flit);
    return control.flit_type inside {FlitPayload, FlitNop};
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

  // ---------------------------------------------------------------------------
  // Flit stage
  // ---------------------------------------------------------------------------
  // The cause is the sender's own reason for the flit, kept with its record
  function void push(ikr_flit_t flit, longint unsigned now, int cause = 0,
                     int unsigned delay = FlitDwell, int unsigned serial = 0);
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
    end else if (lose_link_flits && link_flit(flit)) begin
      corrupt_whole(entry.flit);
      uncorrectable_flits++;
      link_flits_lost++;
    end else inject(entry.flit);
    if (keep_records)
      records.push_back('{control: ikr_flit_codec::get_control(flit),
                        uncorrectable: uncorrectable_flits != lost_before, cause: cause});
    entry.due = now + delay;
    entry.serial = serial;
    pipeline.push_back(entry);
  endfunction

  function bit pop(longint unsigned now, output ikr_flit_t flit);
    if (pipeline.size() == 0 || pipeline[0].due > now) return 1'b0;
    flit = pipeline[0].flit;
    void'(pipeline.pop_front());
    if (arrival != null) arrival.arrive(flit, now);
    return 1'b1;
  endfunction

  // Flits that never go out, because their sender switched to a lane test, leave no record
  function void drop_waiting();
    int unsigned waiting = pipeline.size();
    if (keep_records) repeat (waiting) if (records.size() != 0) void'(records.pop_back());
    dropped_flits += waiting;
    pipeline.delete();
  endfunction

  function void flush();
    pipeline.delete();
    in_flight.delete();
    tap_cycles.delete();
    tap_open   = 0;
    burst_left = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  function void set_lane_fault(int unsigned lane, ikr_lane_fault_e fault, int unsigned ppm);
    lane_fault[lane] = fault;
    bit_error_ppm[lane] = fault == LaneNoisy ? ppm : 0;
    next_bit_error[lane] = draw_bit_gap(bit_error_ppm[lane]);
  endfunction

  function void set_lane_bursts(int unsigned lane, int unsigned rate, int unsigned bytes);
    lane_burst_rate[lane]  = bytes == 0 ? 0 : rate;
    lane_burst_bytes[lane] = bytes;
    lane_burst_left[lane]  = 0;
  endfunction

  function void heal_lane(int unsigned lane);
    set_lane_fault(lane, LaneGood, 0);
    set_lane_bursts(lane, 0, 0);
  endfunction

  function void clear_lane_counts();
    foreach (corrupted_bytes[lane]) corrupted_bytes[lane] = 0;
  endfunction

  // Bits to the next error at a rate in parts per million, a geometric draw
  function longint unsigned draw_bit_gap(int unsigned ppm);
    real uniform;
    if (ppm == 0) return 0;
    if (ppm >= 1000000) return 0;
    uniform = real'($urandom_range(32'hFFFF_FFFE, 1)) / 4294967296.0;
    return longint'($floor($ln(uniform) / $ln(1.0 - real'(ppm) / 1.0e6)));
  endfunction

  // Damage one lane's word of a valid cycle; returns the bytes changed
  function bit [LaneWidth-1:0] damage(int unsigned lane, bit [LaneWidth-1:0] word);
    bit [LaneWidth-1:0] result = word;
    case (lane_fault[lane])
      LaneUnlocked, LaneGarbage: result = {$urandom(), $urandom()};
      LaneNoisy: begin
        int unsigned position = 0;
        if (bit_error_ppm[lane] >= 1000000) result = ~word;
        else
          while (bit_error_ppm[lane] != 0 && position + next_bit_error[lane] < LaneWidth) begin
            position += int'(next_bit_error[lane]);
            result[position] ^= 1'b1;
            position++;
            next_bit_error[lane] = draw_bit_gap(bit_error_ppm[lane]);
          end
        if (bit_error_ppm[lane] != 0 && bit_error_ppm[lane] < 1000000)
          next_bit_error[lane] -= longint'(LaneWidth - position);
      end
      default: ;
    endcase
    if (lane_burst_rate[lane] != 0) begin
      if (lane_burst_left[lane] == 0 && $urandom_range(9999) < lane_burst_rate[lane])
        lane_burst_left[lane] = lane_burst_bytes[lane];
      for (int b = 0; b < LaneBytes && lane_burst_left[lane] != 0; b++) begin
        result[8*b+:8] ^= 8'($urandom_range(255, 1));
        lane_burst_left[lane]--;
      end
    end
    return result;
  endfunction

  // One cycle of the lanes: the transmitter's cycle goes in, the one from the latency before comes
  // out with the faults of each lane. Lock and electrical idle follow the transmitter at once, and
  // a lane outside live is idle, as when its own group's transmitter is.
  function ikr_lane_view_t carry(ikr_lane_cycle_t sent, bit active, ikr_lane_mask_t live = '1);
    ikr_lane_view_t view;
    ikr_lane_cycle_t out;
    int unsigned delay;
    delay = latency_cycles() > FlitDwell ? latency_cycles() - FlitDwell : 1;
    in_flight.push_back(sent);
    out = ikr_lane_idle();
    while (in_flight.size() > delay) out = in_flight.pop_front();

    view.data_valid = active && out.data_valid;
    view.start_flit = active && out.start_flit;
    view.data = view.data_valid ? out.data : '0;
    view.active = active;
    view.serial = view.data_valid ? out.serial : 0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      bit idle = lane_fault[lane] == LaneIdle || !lanes_present[lane] || !live[lane];
      bit locking = active && !idle && lane_fault[lane] != LaneUnlocked;
      if (!locking) lock_count[lane] = 0;
      else if (lock_count[lane] < lock_cycles) lock_count[lane]++;
      view.elec_idle[lane] = !active || idle;
      view.valid[lane] = locking && lock_count[lane] >= lock_cycles;
      if (idle) view.data[LaneWidth*lane+:LaneWidth] = '0;
      else if (view.data_valid && (lane_fault[lane] != LaneGood || lane_burst_rate[lane] != 0)) begin
        bit [LaneWidth-1:0] word = view.data[LaneWidth*lane+:LaneWidth];
        bit [LaneWidth-1:0] changed = damage(lane, word);
        for (int b = 0; b < LaneBytes; b++)
        if (changed[8*b+:8] != word[8*b+:8]) corrupted_bytes[lane]++;
        view.data[LaneWidth*lane+:LaneWidth] = changed;
      end
    end
    return view;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit tap
  // ---------------------------------------------------------------------------
  // A flit or block of the design ends at the next start_flit or the first cycle without data.
  // Its length gives the width, and the lanes without good blocks give the group.
  function void tap(ref ikr_lane_cycle_t sent, input bit active, input longint unsigned now);
    if (tap_open && (!active || !sent.data_valid || sent.start_flit)) close_tap(now);
    if (!active || !sent.data_valid) return;
    if (sent.start_flit) begin
      tap_open = 1;
      tap_serial = ++next_serial;
      sent.serial = tap_serial;
      tap_cycles.delete();
    end
    if (!tap_open) return;
    tap_cycles.push_back(sent.data);
    if (tap_cycles.size() > 4 * FlitBeats) begin
      tap_open = 0;
      tap_cycles.delete();
    end
  endfunction

  function void close_tap(longint unsigned now);
    int unsigned cycles = tap_cycles.size();
    int unsigned width_lanes;
    int unsigned first;
    ikr_flit_t   flit;
    tap_open = 0;
    if (!(cycles inside {FlitBeats, 2 * FlitBeats, 4 * FlitBeats})) return;
    if (cycles == FlitBeats && ikr_lane_blocks::any_good(tap_cycles, '1)) return;
    width_lanes = LaneCount * FlitBeats / cycles;
    first = 0;
    for (int group = LaneCount / width_lanes - 1; group >= 0; group--) begin
      ikr_lane_mask_t lanes = ikr_lane_mask_t'(((1 << width_lanes) - 1) << (width_lanes * group));
      if (!ikr_lane_blocks::any_good(tap_cycles, lanes)) first = width_lanes * group;
    end
    for (int c = 0; c < cycles; c++)
    for (int k = 0; k < width_lanes; k++)
    for (int j = 0; j < LaneBytes; j++)
    flit[8*width_lanes*c+j*width_lanes+k] = tap_cycles[c][LaneWidth*(first+k)+8*j+:8];

    // Due when the flit's last cycle has crossed the latency, as before the lanes were modelled
    sent_flits[tap_serial] = flit;
    sent_serials.push_back(tap_serial);
    if (sent_serials.size() > 256) sent_flits.delete(sent_serials.pop_front());
    push(flit, now, 0, latency_cycles() > 2 ? latency_cycles() - 1 : FlitDwell, tap_serial);
  endfunction

  // The receiver's copy of a tapped flit, after the lanes: what they changed goes into the entry
  function void damage_flit(int unsigned serial, const ref ikr_flit_t received);
    ikr_flit_t sent;
    bit changed;
    if (serial == 0 || !sent_flits.exists(serial)) return;
    sent = sent_flits[serial];
    sent_flits.delete(serial);
    for (int i = 0; i < FlitBytes; i++) if (sent[i] != received[i]) changed = 1;
    if (!changed) return;
    damaged_flits++;
    foreach (pipeline[e])
    if (pipeline[e].serial == serial) begin
      for (int i = 0; i < FlitBytes; i++) pipeline[e].flit[i] ^= sent[i] ^ received[i];
      return;
    end
  endfunction
endclass
