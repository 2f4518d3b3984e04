// Misbehaviour and sizing knobs of one link partner

class ikr_partner_knobs;
  // Replay and flow control of the partner itself
  bit selective = 1'b1;
  int unsigned replay_window = 128;
  int unsigned hold_flits = 32;
  // Cycles without ack progress before a resend from A, 0 is automatic as in a port at reset
  int unsigned ack_timeout = 1000;
  // Cycles a NAK may stay unanswered before go-back-N, 0 is automatic from the measured round trip
  int unsigned nak_timeout = 0;
  // Hold depth the automatic timeouts assume, 0 is the partner's own receive window
  int unsigned timer_hold_flits = 0;
  // Cycles the NAK of E may stay unanswered before its repeat, 0 is off. Off until the port
  // takes the repeat NAK; the chapter proposes 64.
  int unsigned nak_repeat = 32;
  ikr_credit_t own_credit[3];  // advertised to the design, zero means infinite

  // Misbehaviour, rates per 10,000 TLPs or flits
  int unsigned malformed_rate = 0;  // TLP sent with an undefined type byte
  int unsigned unexpected_cpl_rate = 0;  // completion for a tag never requested
  int unsigned duplicate_cpl_rate = 0;  // a completion sent twice
  int unsigned wrong_length_cpl_rate = 0;  // a completion with a wrong byte count and length
  bit ignore_credits = 1'b0;  // send past the design's credit limits
  int unsigned flood_completions = 0;  // small unexpected completions queued at once
  bit [IdWidth-1:0] flood_requester_id;
  bit withhold_completions = 1'b0;  // never answer a request
  bit withhold_credits = 1'b0;  // advertise finite credit and never return it
  bit freeze_acks = 1'b0;  // keep sending the same ack
  bit send_training_in_l0 = 1'b0;  // force the design into recovery
  bit start_lane_test = 1'b0;  // enter recovery with a lane test at the next L0 cycle
  // Restart from detect at this cycle with the lanes kept active, so that sequence and replay
  // state start again without a link loss the design can see, 0 off
  longint unsigned restart_at = 0;

  // Lanes, as the lane registers of the design; times in cycles of 2.5 ns
  int unsigned max_width = 8;  // lane count offered in the next lane test
  bit repair_enable = 1'b1;
  int unsigned repair_time_cycles = 400000;
  int unsigned stable_blocks = 16;
  int unsigned lane_error_limit = 1000;  // corrected symbols of a lane in a window, 0 off
  int unsigned lane_error_window_cycles = 40000;
  int unsigned recovery_run = 8;  // consecutive failed flits in L0, 0 off
  int unsigned run_recovery_limit = 4;  // run-started recoveries before a long lane test, 0 off
  int unsigned run_recovery_window_cycles = 4000000;

  function new();
    foreach (own_credit[c]) own_credit[c] = '0;
    void'($value$plusargs("partner_nak_repeat=%d", nak_repeat));
    void'($value$plusargs("partner_nak_timeout=%d", nak_timeout));
    void'($value$plusargs("partner_max_width=%d", max_width));
  endfunction
endclass
