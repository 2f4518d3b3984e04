// Transmit side of the flit layer. A free-running beat counter divides time into four-cycle flit
// slots, and at the start of each slot we pick what the slot carries: nothing, a training flit, a
// resend from the replay engine, a new payload flit from the region builder, or a NOP flit. New
// payload flits are copied to the replay engine as they leave the selection stage. Link control is
// sampled at beat 3, so every flit on the wire carries the newest ack and credit update, and the
// encoder then adds CRC, FEC and the lane striping.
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
    output logic [BeatWidth-1:0] pipe_data,
    output logic pipe_data_valid,
    output logic pipe_start_flit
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

  assign slot_first = (slot_beat == '0);
  assign slot_last  = (slot_beat == 2'(LastBeat));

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
      slot_beat <= slot_beat + 2'd1;
      if (slot_first) begin
        slot_kind     <= slot_choice;
        slot_sequence <= current_sequence;
      end
    end
  end

  assign resend_ready = (current_kind == SlotResend);

  // The region is copied out at the slot start so the builder can refill it during the slot
  assign region_done = (current_kind == SlotPayload) && slot_first;

  // Hand over a partly built region only when the next slot can take it
  assign close_request = slot_last && transmit_enable && !training_enable && !window_full
      && !resend_valid;

  // ---------------------------------------------------------------------------
  // Beat contents
  // ---------------------------------------------------------------------------
  localparam int unsigned RestWidth = FlitTlpWidth - BeatWidth;

  logic [RestWidth-1:0] region_rest;
  logic [BeatWidth-1:0] region_beat;
  logic [BeatWidth-1:0] tlp_part;
  ikr_link_control_t control;
  logic [BeatWidth-1:0] selected_beat;
  logic send_nak;
  logic send_update;

  always_comb begin
    unique case (slot_beat)
      2'd0: region_beat = region_data[0+:BeatWidth];
      2'd1: region_beat = region_rest[0+:BeatWidth];
      2'd2: region_beat = region_rest[BeatWidth+:BeatWidth];
      default: region_beat = BeatWidth'(region_rest[2*BeatWidth+:RegionLastBeatBits]);
    endcase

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
    end else begin
      select_valid          <= (current_kind != SlotIdle);
      select_start          <= (current_kind != SlotIdle) && slot_first;
      select_index          <= slot_beat;
      replay_write_valid    <= (current_kind == SlotPayload);
      replay_write_index    <= slot_beat;
      replay_write_sequence <= current_sequence;
      new_flit_sent         <= (current_kind == SlotPayload) && slot_first;
      nak_sent              <= send_nak && slot_last;
      update_sent           <= send_update && slot_last;
      training_sent         <= (current_kind == SlotTraining) && slot_last;
    end
  end

  always_ff @(posedge clk) begin
    if (region_done) begin
      region_rest <= region_data[FlitTlpWidth-1:BeatWidth];
    end
    select_data <= selected_beat;
    if (current_kind == SlotPayload) begin
      replay_write_data <= region_beat;
    end
  end

  // ---------------------------------------------------------------------------
  // CRC, FEC and lanes
  // ---------------------------------------------------------------------------
  ikr_flit_encoder #(
      .Cfg(Cfg)
  ) u_encoder (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (select_valid),
      .beat_start     (select_start),
      .beat_index     (select_index),
      .beat_data      (select_data),
      .pipe_data      (pipe_data),
      .pipe_data_valid(pipe_data_valid),
      .pipe_start_flit(pipe_start_flit)
  );

`ifndef SYNTHESIS
  no_payload_while_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_first && current_kind == SlotPayload |-> !window_full);
  resend_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      resend_ready |-> resend_valid && resend_index == slot_beat);
  resend_only_at_slot_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_first && resend_valid && transmit_enable && !training_enable |-> resend_index == '0);
  one_flit_per_four_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_start_flit |=> !pipe_start_flit [* 3] ##1 (pipe_start_flit || !pipe_data_valid));
  no_gap_inside_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_start_flit |-> pipe_data_valid ##1 pipe_data_valid [* 3]);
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
