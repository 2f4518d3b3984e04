// Checks the lane test block slots of one lane. A slot begins at every start_flit and four valid
// cycles after the previous one, and we run the CRC-32 over it one lane word a cycle. The result
// comes one cycle after the slot's last cycle, and a start_flit inside a slot ends it as failed.
// Fields are taken from the slot's first cycle, so they mean something only with good.
module ikr_lane_block_check
  import ikr_pkg::*;
  import ikr_lane_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input logic clk,
    input logic rst_n,

    input logic       data_valid,
    input logic       start_flit,
    input lane_word_t data,
    input logic       lane_valid,
    input logic       lane_elec_idle,

    output logic            done,
    output logic            good,
    output ikr_lane_block_t fields
);

  localparam block_cycle_t LastCycle = block_cycle_t'(LaneBlockCycles - 1);

  logic in_slot;
  block_cycle_t next_cycle;
  block_cycle_t cycle;
  logic accept;
  logic cut;
  logic lane_ok;
  logic header_ok;
  lane_crc_t crc;
  lane_crc_t crc_final;

  assign accept = data_valid && (start_flit || in_slot);
  assign cycle = start_flit ? '0 : next_cycle;
  assign cut = data_valid && start_flit && in_slot && (next_cycle != '0);
  assign lane_ok = lane_valid && !lane_elec_idle;
  assign crc_final = lane_crc_tail(crc, data[8*LaneBlockTailBytes-1:0]);

  // Slot position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_slot    <= 1'b0;
      next_cycle <= '0;
    end else if (accept) begin
      in_slot    <= 1'b1;
      next_cycle <= cycle + 1'b1;
    end
  end

  // Running CRC and header
  always_ff @(posedge clk) begin
    if (accept) begin
      if (cycle == '0) begin
        crc <= lane_crc_word(LaneCrcInit, data);
        fields <= lane_fields_from_bytes(data[LaneBlockFieldWidth-1:0]);
      end else begin
        crc <= lane_crc_word(crc, data);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_ok <= 1'b0;
    end else if (accept) begin
      if (cycle == '0) begin
        header_ok <= lane_ok && lane_kind_known(data[7:0]) && (data[15:8] == 8'(Lane));
      end else begin
        header_ok <= header_ok && lane_ok;
      end
    end
  end

  // Result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= 1'b0;
      good <= 1'b0;
    end else begin
      done <= cut || (accept && cycle == LastCycle);
      good <= accept && cycle == LastCycle && header_ok && lane_ok && (lane_crc_wire(
          crc_final
      ) == data[LaneWidth-1:8*LaneBlockTailBytes]);
    end
  end

`ifndef SYNTHESIS
  // Valid cycles of the slot that ended
  logic [2:0] slot_length;
  logic [2:0] ended_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_length  <= '0;
      ended_length <= '0;
    end else if (accept) begin
      slot_length  <= start_flit || slot_length == 3'(LaneBlockCycles) ? 3'd1 : slot_length + 3'd1;
      ended_length <= cut ? slot_length : slot_length + 3'd1;
    end
  end

  good_only_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) good |-> done);
  good_block_four_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) good |-> ended_length == 3'(LaneBlockCycles));
  cut_block_fails :
  assert property (@(posedge clk) disable iff (!rst_n) cut |=> done && !good);
  slot_starts_at_start_flit :
  assert property (@(posedge clk) disable iff (!rst_n) !in_slot |-> !accept || start_flit);
`endif

endmodule
