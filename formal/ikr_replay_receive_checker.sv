// Replay receive properties, bound into every ikr_replay_receive
module ikr_replay_receive_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter int unsigned SequenceWidth = SeqWidth
) (
    input logic clk,
    input logic rst_n,

    input logic [SequenceWidth-1:0] flit_sequence,
    input logic hold_release,
    input logic nak_sent,
    input logic [SequenceWidth-1:0] control_ack,
    input ikr_nak_kind_e control_nak_kind,
    input logic [NakOffsetWidth-1:0] control_nak_offset,

    input logic [SequenceWidth-1:0] expected,
    input logic [SequenceWidth-1:0] unread,
    input logic [Cfg.hold_depth-1:0] filled,
    input logic ram_write_enable,
    input logic [((Cfg.hold_depth > 1) ? $clog2(Cfg.hold_depth) : 1):0] ram_write_address,
    input logic enter_go_back,
    input logic recovery_apply
);

  localparam int unsigned HoldDepth = Cfg.hold_depth;
  localparam int unsigned SlotWidth = (HoldDepth > 1) ? $clog2(HoldDepth) : 1;
  localparam int unsigned CountWidth = SequenceWidth + 2;
  localparam int unsigned SequenceCount = 1 << SequenceWidth;

  typedef logic [SequenceWidth-1:0] seq_t;
  typedef logic [HoldDepth-1:0] slots_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;

  // Hold buffer writes seen at the RAM
  logic  first_write;
  logic  second_write;
  slot_t write_slot;
  logic  last_first_write;
  slot_t last_write_slot;

  assign first_write  = ram_write_enable && !ram_write_address[0];
  assign second_write = ram_write_enable && ram_write_address[0];
  assign write_slot   = ram_write_address[SlotWidth:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_first_write <= 1'b0;
      last_write_slot  <= '0;
    end else begin
      last_first_write <= first_write;
      last_write_slot  <= write_slot;
    end
  end

  // Slots of [U, E), which wait for the unpacker
  seq_t   in_order;
  slots_t in_order_slots;

  assign in_order = expected - unread;

  always_comb begin
    slot_t distance;
    for (int slot = 0; slot < HoldDepth; slot++) begin
      distance = slot_t'(slot) - unread[SlotWidth-1:0];
      in_order_slots[slot] = (seq_t'(distance) < in_order);
    end
  end

  // Unread slots: written, not yet released, and not dropped by a fall-back
  logic   fall_back;
  slots_t write_mask;
  slots_t release_mask;
  slots_t occupied;

  assign fall_back = enter_go_back || recovery_apply;
  assign write_mask = first_write ? slots_t'(1) << write_slot : '0;
  assign release_mask = hold_release ? slots_t'(1) << unread[SlotWidth-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied <= '0;
    end else if (fall_back) begin
      occupied <= occupied & in_order_slots & ~release_mask;
    end else begin
      occupied <= (occupied | write_mask) & ~release_mask;
    end
  end

  // Window as places: E - U without wrap, and free hold slots
  seq_t   last_expected;
  seq_t   last_unread;
  logic   last_release;
  seq_t   accepted;
  seq_t   read;
  count_t in_order_count;
  count_t in_order_now;
  count_t free_slots;
  count_t dropped;

  assign accepted = expected - last_expected;
  assign read = unread - last_unread;
  assign in_order_now = in_order_count + count_t'(accepted) - count_t'(read);
  assign dropped = fall_back ? count_t'($countones(
      occupied & ~in_order_slots & ~release_mask
  )) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_expected <= '0;
      last_unread <= '0;
      last_release <= 1'b0;
      in_order_count <= '0;
      free_slots <= count_t'(HoldDepth);
    end else begin
      last_expected <= expected;
      last_unread <= unread;
      last_release <= hold_release;
      in_order_count <= in_order_now;
      free_slots <= free_slots + count_t'(hold_release) + dropped - count_t'(first_write);
    end
  end

  // Selective NAKs since the arrival of their flit
  logic selective_sent;
  seq_t nak_sequence;
  logic [SequenceCount-1:0] naked;
  logic [SequenceCount-1:0] ever_naked;
  logic [SequenceCount-1:0] set_mask;
  logic [SequenceCount-1:0] arrived_mask;

  assign selective_sent = nak_sent && (control_nak_kind == NakSelective);
  assign nak_sequence = control_ack + 1'b1 + seq_t'(control_nak_offset);
  assign set_mask = selective_sent ? (SequenceCount)'(1) << nak_sequence : '0;
  assign arrived_mask = first_write ? (SequenceCount)'(1) << flit_sequence : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ever_naked <= '0;
    end else begin
      ever_naked <= ever_naked | set_mask;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      naked <= '0;
    end else if (recovery_apply) begin
      naked <= '0;
    end else begin
      naked <= (naked & ~arrived_mask) | set_mask;
    end
  end

  // Properties
  window_ordered :
  assert property (@(posedge clk) !rst_n ||
      ((in_order <= seq_t'(HoldDepth)) && (in_order_now == count_t'(in_order))));
  unread_steps_by_release :
  assert property (@(posedge clk) !rst_n || (unread == last_unread + seq_t'(last_release)));
  write_into_free_slot :
  assert property (@(posedge clk) !rst_n || !first_write ||
      (!occupied[write_slot] && (write_slot == flit_sequence[SlotWidth-1:0]) &&
       ((flit_sequence - expected) < (seq_t'(HoldDepth) - in_order))));
  second_half_same_slot :
  assert property (@(posedge clk) !rst_n || !second_write ||
      (last_first_write && (write_slot == last_write_slot)));
  in_order_slots_held :
  assert property (@(posedge clk) !rst_n || ((occupied & in_order_slots) == in_order_slots));
  held_flags_match :
  assert property (@(posedge clk) !rst_n || (occupied == filled));
  slots_conserved :
  assert property (@(posedge clk) !rst_n || (free_slots + count_t'($countones(
      filled
  )) == count_t'(HoldDepth)));
  nak_once :
  assert property (@(posedge clk) !rst_n || !selective_sent || !naked[nak_sequence]);
  nak_of_missing_flit :
  assert property (@(posedge clk) !rst_n || !selective_sent ||
      (((nak_sequence - expected) < (seq_t'(HoldDepth) - in_order)) &&
       !occupied[nak_sequence[SlotWidth-1:0]]));

  window_full :
  cover property (@(posedge clk) rst_n && (in_order == seq_t'(HoldDepth)));
  held_flit_dropped :
  cover property (@(posedge clk) rst_n && (dropped != '0));
  selective_nak :
  cover property (@(posedge clk) rst_n && selective_sent);
  nak_after_arrival :
  cover property (@(posedge clk) rst_n && selective_sent && ever_naked[nak_sequence] &&
      !naked[nak_sequence]);

endmodule
