// Transmit side of the flit layer. The lane unit's beat strobe divides time into four-beat flit
// slots, one beat every 1, 2 or 4 cycles with the width, and at the start of each slot we pick what
// the slot carries: nothing, a training flit, a resend from the replay engine, a new payload flit
// from the region builder, or a NOP flit. A new payload flit is copied to the replay engine on the
// four cycles from its slot start. Link control is sampled at beat 3, so every flit carries the
// newest ack and credit update, and the encoder then adds CRC and FEC.
module ikr_flit_packer
  import ikr_pkg::*;
  import ikr_flit_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic tlp_hdr_valid,
    output logic tlp_hdr_ready,
    input ikr_tlp_hdr_t tlp_hdr,
    input logic tlp_beat_valid,
    output logic tlp_beat_ready,
    input ikr_beat_t tlp_beat,
    output logic replay_write_valid,
    output logic [SeqWidth-1:0] replay_write_sequence,
    output logic [1:0] replay_write_index,
    output logic [BeatWidth-1:0] replay_write_data,
    input logic resend_valid,
    output logic resend_ready,
    input logic [SeqWidth-1:0] resend_sequence,
    input logic [1:0] resend_index,
    input logic [BeatWidth-1:0] resend_data,
    input logic [SeqWidth-1:0] next_sequence,
    input logic window_full,
    output logic new_flit_sent,
    input logic [SeqWidth-1:0] control_ack,
    input ikr_nak_kind_e control_nak_kind,
    input logic [NakOffsetWidth-1:0] control_nak_offset,
    output logic nak_sent,
    input ikr_class_e update_class,
    input ikr_credit_t update_credit,
    output logic update_sent,
    input logic transmit_enable,
    input logic training_enable,
    input ikr_training_set_t training_set,
    output logic training_sent,
    output logic training_started,
    output logic transmit_busy,
    input logic beat_strobe,
    input logic strobe_first,
    output logic [BeatWidth-1:0] tx_beat,
    output logic tx_beat_valid,
    output logic tx_beat_start
);

  localparam int unsigned LastBeat = FlitBeats - 1;
  localparam int unsigned ControlBeatOffset = FlitControlOffset - LastBeat * BeatBytes;
  localparam int unsigned RegionLastBeatBits = LastBeatDwords * DwordWidth;
  localparam int unsigned TrainingBytes = 12;
  localparam int unsigned TrainingWidth = 8 * TrainingBytes;

  typedef enum logic [2:0] {
    SlotIdle,
    SlotTraining,
    SlotResend,
    SlotPayload,
    SlotNop
  } slot_kind_e;

  // ---------------------------------------------------------------------------
  // Region builder
  // ---------------------------------------------------------------------------
  logic close_request;
  logic region_done;
  logic region_valid;
  logic [FlitTlpWidth-1:0] region_data;

  ikr_flit_region_builder u_region_builder (
      .clk           (clk),
      .rst_n         (rst_n),
      .tlp_hdr_valid (tlp_hdr_valid),
      .tlp_hdr_ready (tlp_hdr_ready),
      .tlp_hdr       (tlp_hdr),
      .tlp_beat_valid(tlp_beat_valid),
      .tlp_beat_ready(tlp_beat_ready),
      .tlp_beat      (tlp_beat),
      .close_request (close_request),
      .region_done   (region_done),
      .region_valid  (region_valid),
      .region_data   (region_data)
  );

  // ---------------------------------------------------------------------------
  // Flit slots
  // ---------------------------------------------------------------------------
  logic [1:0] slot_beat;
  slot_kind_e slot_kind;
  slot_kind_e slot_choice;
  slot_kind_e current_kind;
  logic [SeqWidth-1:0] slot_sequence;
  logic [SeqWidth-1:0] current_sequence;
  logic slot_first;
  logic slot_last;
  logic slot_between;
  logic beat_moves;

  assign slot_first = beat_strobe && strobe_first;
  assign slot_last = beat_strobe && (slot_beat == 2'(LastBeat));
  assign slot_between = !beat_strobe && (slot_beat == '0);

  always_comb begin
    if (!transmit_enable) begin
      slot_choice = SlotIdle;
    end else if (training_enable) begin
      slot_choice = SlotTraining;
    end else if (resend_valid) begin
      slot_choice = SlotResend;
    end else if (region_valid && !window_full) begin
      slot_choice = SlotPayload;
    end else begin
      slot_choice = SlotNop;
    end
  end

  assign current_kind = slot_first ? slot_choice : slot_kind;
  assign beat_moves   = beat_strobe && (current_kind != SlotIdle);

  always_comb begin
    unique case (slot_choice)
      SlotResend: current_sequence = resend_sequence;
      SlotTraining, SlotIdle: current_sequence = '0;
      default: current_sequence = next_sequence;
    endcase
    if (!slot_first) begin
      current_sequence = slot_sequence;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_beat     <= '0;
      slot_kind     <= SlotIdle;
      slot_sequence <= '0;
    end else begin
      if (beat_strobe) begin
        slot_beat <= slot_beat + 2'd1;
      end
      if (slot_first) begin
        slot_kind     <= slot_choice;
        slot_sequence <= current_sequence;
      end
    end
  end

  assign resend_ready = beat_strobe && (current_kind == SlotResend);

  // The region is copied out at the slot start so the builder can refill it during the slot
  assign region_done = (current_kind == SlotPayload) && slot_first;

  // Hand over a partly built region only when the next slot can take it. At x4 and x2 the request
  // stays up in the cycles up to the next slot, so a TLP that arrives there still makes it.
  assign close_request = (slot_last || slot_between) && transmit_enable && !training_enable
      && !window_full && !resend_valid;

  // ---------------------------------------------------------------------------
  // Beat contents
  // ---------------------------------------------------------------------------
  localparam int unsigned RestWidth = FlitTlpWidth - BeatWidth;

  logic [RestWidth-1:0] region_rest;
  logic [BeatWidth-1:0] region_beat;
  logic [BeatWidth-1:0] write_beat_data;
  logic [BeatWidth-1:0] tlp_part;
  ikr_link_control_t control;
  logic [BeatWidth-1:0] selected_beat;
  logic send_nak;
  logic send_update;

  function automatic logic [BeatWidth-1:0] region_part(
      logic [1:0] index, logic [BeatWidth-1:0] first, logic [RestWidth-1:0] rest);
    unique case (index)
      2'd0: return first;
      2'd1: return rest[0+:BeatWidth];
      2'd2: return rest[BeatWidth+:BeatWidth];
      default: return BeatWidth'(rest[2*BeatWidth+:RegionLastBeatBits]);
    endcase
  endfunction

  assign region_beat = region_part(slot_beat, region_data[0+:BeatWidth], region_rest);

  always_comb begin
    unique case (current_kind)
      SlotPayload: tlp_part = region_beat;
      SlotResend: begin
        tlp_part = resend_data;
        if (slot_last) begin
          tlp_part[BeatWidth-1:RegionLastBeatBits] = '0;
        end
      end
      SlotTraining: tlp_part = slot_first ? BeatWidth'(swap_training({training_set, 4'b0000})) : '0;
      default: tlp_part = '0;
    endcase
  end

  assign send_nak = (current_kind inside {SlotNop, SlotPayload, SlotResend})
      && (control_nak_kind != NakNone);
  assign send_update = (current_kind inside {SlotNop, SlotPayload, SlotResend})
      && (update_class != ClassNone);

  always_comb begin
    control = '0;
    unique case (current_kind)
      SlotTraining: control.flit_type = FlitTraining;
      SlotNop: control.flit_type = FlitNop;
      default: control.flit_type = FlitPayload;
    endcase
    if (current_kind != SlotTraining) begin
      control.sequence_number = current_sequence;
      control.ack = control_ack;
      control.nak_kind = control_nak_kind;
      control.nak_offset = control_nak_offset;
      control.credit_class = update_class;
      if (update_class != ClassNone) begin
        control.header_limit = update_credit.header;
        control.data_limit   = update_credit.data;
      end
    end

    selected_beat = tlp_part;
    if (slot_last) begin
      selected_beat[8*ControlBeatOffset+:ControlWidth] = swap_control(control);
    end
  end

  // Training set as flit bytes 0..11, byte 0 from the most significant end
  function automatic logic [TrainingWidth-1:0] swap_training(logic [TrainingWidth-1:0] value);
    logic [TrainingWidth-1:0] swapped;
    for (int k = 0; k < TrainingBytes; k++) begin
      swapped[8*k+:8] = value[8*(TrainingBytes-1-k)+:8];
    end
    return swapped;
  endfunction

  // ---------------------------------------------------------------------------
  // Replay copy
  // ---------------------------------------------------------------------------
  // A new flit goes to the replay buffer on four consecutive cycles from its slot start, whatever
  // the width, because the whole region is known by then. The replay engine relies on this so
  // that a resend, which reads the buffer ahead of the slot that sends it, never reads a row
  // before it is written.
  logic write_active;
  logic [1:0] write_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_active <= 1'b0;
      write_beat   <= '0;
    end else if (region_done) begin
      write_active <= 1'b1;
      write_beat   <= 2'd1;
    end else if (write_active) begin
      write_active <= (write_beat != 2'(LastBeat));
      write_beat   <= write_beat + 2'd1;
    end
  end

  assign write_beat_data = region_part(
      region_done ? 2'd0 : write_beat, region_data[0+:BeatWidth], region_rest
  );

  // ---------------------------------------------------------------------------
  // Selection stage
  // ---------------------------------------------------------------------------
  logic select_valid;
  logic select_start;
  logic [1:0] select_index;
  logic [BeatWidth-1:0] select_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid          <= 1'b0;
      select_start          <= 1'b0;
      select_index          <= '0;
      replay_write_valid    <= 1'b0;
      replay_write_index    <= '0;
      replay_write_sequence <= '0;
      new_flit_sent         <= 1'b0;
      nak_sent              <= 1'b0;
      update_sent           <= 1'b0;
      training_sent         <= 1'b0;
      training_started      <= 1'b0;
    end else begin
      select_valid          <= beat_moves;
      select_start          <= beat_moves && slot_first;
      select_index          <= slot_beat;
      replay_write_valid    <= region_done || write_active;
      replay_write_index    <= region_done ? 2'd0 : write_beat;
      replay_write_sequence <= current_sequence;
      new_flit_sent         <= region_done;
      nak_sent              <= send_nak && slot_last;
      update_sent           <= send_update && slot_last;
      training_sent         <= (current_kind == SlotTraining) && slot_last;
      training_started      <= (current_kind == SlotTraining) && slot_first;
    end
  end

  always_ff @(posedge clk) begin
    if (region_done) begin
      region_rest <= region_data[FlitTlpWidth-1:BeatWidth];
    end
    if (beat_moves) begin
      select_data <= selected_beat;
    end
    if (region_done || write_active) begin
      replay_write_data <= write_beat_data;
    end
  end

  // ---------------------------------------------------------------------------
  // CRC and FEC
  // ---------------------------------------------------------------------------
  logic encoder_busy;

  ikr_flit_encoder #(
      .Cfg(Cfg)
  ) u_encoder (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (select_valid),
      .beat_start   (select_start),
      .beat_index   (select_index),
      .beat_data    (select_data),
      .tx_beat      (tx_beat),
      .tx_beat_valid(tx_beat_valid),
      .tx_beat_start(tx_beat_start),
      .busy         (encoder_busy)
  );

  // A flit slot that has begun, or beats on their way to the lane unit
  assign transmit_busy = ((slot_kind != SlotIdle) && (slot_beat != '0)) || select_valid
      || encoder_busy;

`ifndef SYNTHESIS
  logic [1:0] sent_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_beats <= '0;
    end else if (tx_beat_valid) begin
      sent_beats <= tx_beat_start ? 2'd1 : sent_beats + 2'd1;
    end
  end

  no_payload_while_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_first && current_kind == SlotPayload |-> !window_full);
  resend_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      resend_ready |-> resend_valid && resend_index == slot_beat);
  resend_only_at_slot_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_first && resend_valid && transmit_enable && !training_enable |-> resend_index == '0);
  strobe_first_at_beat_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_strobe |-> strobe_first == (slot_beat == '0));
  flit_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_beat_valid |-> tx_beat_start == (sent_beats == '0));
  replay_copy_before_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_first |-> !write_active);
  training_start_sampled :
  assert property (@(posedge clk) disable iff (!rst_n) training_started |-> $past(
      transmit_enable && training_enable
  ));
  busy_while_moving :
  assert property (@(posedge clk) disable iff (!rst_n) beat_moves |=> transmit_busy);
  idle_stays_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !transmit_busy && !beat_moves |=> !transmit_busy);
  idle_sends_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !transmit_busy && !beat_moves |=> !tx_beat_valid);
  region_taken_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) region_done |-> region_valid);
  // The arbiter withdraws an untaken header when the link leaves L0 or the port is contained,
  // and its own assertion allows that and nothing else; here the header must not change
  header_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      tlp_hdr_valid && !tlp_hdr_ready |=> !tlp_hdr_valid || $stable(
      tlp_hdr
  ));
  beat_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      tlp_beat_valid && !tlp_beat_ready |=> tlp_beat_valid && $stable(
      tlp_beat
  ));
`endif

endmodule
