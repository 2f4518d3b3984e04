// Credit place invariant of the receive side, per finite class
module ikr_credit_place_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,

    // credit manager
    input ikr_credit_t [2:0] limit,
    input ikr_credit_t [2:0] sent,
    input ikr_credit_t [2:0] consumed,

    // the receive checker's consume and drop pulses, counted by the credit manager a cycle later
    input logic consume_valid,
    input ikr_class_e consume_class,
    input logic drop_valid,
    input ikr_class_e drop_class,

    // receive checker stages, counted from the header's arrival, and output registers
    input logic checker_raw_valid,
    input ikr_class_e checker_raw_class,
    input logic checker_decoded_valid,
    input ikr_class_e checker_decoded_class,
    input logic checker_posted_held,
    input logic checker_non_posted_held,

    // receive posted queue, a TLP counts from its header push to its credit release
    input logic [$clog2(Cfg.rx_p_headers+1)-1:0] posted_length_count,
    input logic [2:0] posted_release_count,

    // receive non-posted queue and its release FIFO
    input logic [$clog2(Cfg.rx_np_headers+1)-1:0] non_posted_count,
    input logic [2:0] non_posted_release_count
);

  localparam int unsigned CountWidth = HeaderCreditWidth + 2;

  typedef logic [HeaderCreditWidth-1:0] header_count_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam count_t PostedInitial = count_t'(Cfg.rx_p_headers);
  localparam count_t NonPostedInitial = count_t'(Cfg.rx_np_headers);

  // Pulses on their way to the credit manager
  logic posted_consume_pending;
  logic posted_drop_pending;
  logic non_posted_consume_pending;
  logic non_posted_drop_pending;
  logic posted_overflow_now;
  logic non_posted_overflow_now;
  logic posted_overflowed;
  logic non_posted_overflowed;

  assign posted_consume_pending = consume_valid && (consume_class == ClassPosted);
  assign posted_drop_pending = drop_valid && (drop_class == ClassPosted);
  assign non_posted_consume_pending = consume_valid && (consume_class == ClassNonPosted);
  assign non_posted_drop_pending = drop_valid && (drop_class == ClassNonPosted);

  // A partner that sends a header beyond the advertised limit voids the places of its class
  assign posted_overflow_now = posted_consume_pending
      && (sent[ClassPosted].header == consumed[ClassPosted].header);
  assign non_posted_overflow_now = non_posted_consume_pending
      && (sent[ClassNonPosted].header == consumed[ClassNonPosted].header);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_overflowed <= 1'b0;
      non_posted_overflowed <= 1'b0;
    end else begin
      posted_overflowed <= posted_overflowed || posted_overflow_now;
      non_posted_overflowed <= non_posted_overflowed || non_posted_overflow_now;
    end
  end

  // Headers inside the receive checker, ahead of its routing stage
  count_t posted_staged;
  count_t non_posted_staged;

  assign posted_staged = count_t'(checker_raw_valid && (checker_raw_class == ClassPosted))
      + count_t'(checker_decoded_valid && (checker_decoded_class == ClassPosted));
  assign non_posted_staged = count_t'(checker_raw_valid && (checker_raw_class == ClassNonPosted))
      + count_t'(checker_decoded_valid && (checker_decoded_class == ClassNonPosted));

  // Places of the header credits
  count_t posted_advertised;
  count_t posted_unadvertised;
  count_t posted_held;
  count_t non_posted_advertised;
  count_t non_posted_unadvertised;
  count_t non_posted_held;

  assign posted_advertised = count_t'(header_count_t'(
      sent[ClassPosted].header - consumed[ClassPosted].header
      - HeaderCreditWidth'(posted_consume_pending)));
  assign posted_unadvertised = count_t'(header_count_t'(
      limit[ClassPosted].header - sent[ClassPosted].header
      + HeaderCreditWidth'(posted_drop_pending)));
  assign posted_held = posted_staged + count_t'(checker_posted_held) + count_t'(posted_length_count)
      + count_t'(posted_release_count);

  assign non_posted_advertised = count_t'(header_count_t'(
      sent[ClassNonPosted].header - consumed[ClassNonPosted].header
      - HeaderCreditWidth'(non_posted_consume_pending)));
  assign non_posted_unadvertised = count_t'(header_count_t'(
      limit[ClassNonPosted].header - sent[ClassNonPosted].header
      + HeaderCreditWidth'(non_posted_drop_pending)));
  assign non_posted_held = non_posted_staged + count_t'(checker_non_posted_held)
      + count_t'(non_posted_count)
      + count_t'(non_posted_release_count);

  // Properties
  posted_places_conserved :
  assert property (@(posedge clk) !rst_n || posted_overflowed || posted_overflow_now
      || (posted_advertised + posted_unadvertised + posted_held == PostedInitial));
  non_posted_places_conserved :
  assert property (@(posedge clk) !rst_n || non_posted_overflowed || non_posted_overflow_now
      || (non_posted_advertised + non_posted_unadvertised + non_posted_held == NonPostedInitial));

  posted_queue_full :
  cover property (@(posedge clk) rst_n && !posted_overflowed && (posted_held == PostedInitial));
  non_posted_queue_full :
  cover property (@(posedge clk) rst_n && !non_posted_overflowed && (non_posted_held == NonPostedInitial));
  posted_release_waiting :
  cover property (@(posedge clk) rst_n && !posted_overflowed && (posted_release_count != '0));
  non_posted_release_waiting :
  cover property (@(posedge clk) rst_n && !non_posted_overflowed
      && (non_posted_release_count != '0));

endmodule
