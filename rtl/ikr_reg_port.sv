// Register block of one link core: control fields, pulses and the status read view.
// Reads decode the word offset combinationally, and the APB front end registers the result in
// the setup phase. Writes arrive in the access phase, at the same offset, with their byte strobes.
module ikr_reg_port
  import ikr_pkg::*;
#(
    parameter int unsigned OffsetWidth = 6
) (
    input  logic                                 clk,
    input  logic                                 sync_rst_n,
    input  logic              [ OffsetWidth-1:0] offset,
    input  logic                                 write_valid,
    input  logic              [ApbDataWidth-1:0] write_data,
    input  logic              [             3:0] write_strobe,
    output logic              [ApbDataWidth-1:0] read_data,
    output logic                                 read_hit,
    output ikr_port_control_t                    control,
    input  ikr_port_status_t                     status
);

  // Word offsets, byte offset divided by four
  localparam int unsigned RegControl = 'h00;
  localparam int unsigned RegCommand = 'h01;
  localparam int unsigned RegIdentity = 'h02;
  localparam int unsigned RegCplTimeout = 'h03;
  localparam int unsigned RegStarvationTimeout = 'h04;
  localparam int unsigned RegAckTimeout = 'h05;
  localparam int unsigned RegNakTimeout = 'h06;
  localparam int unsigned RegRecoveryTimeout = 'h07;
  localparam int unsigned RegRecoveryRun = 'h08;
  localparam int unsigned RegFloodLimit = 'h09;
  localparam int unsigned RegErrorMask = 'h0A;
  localparam int unsigned RegErrorSeverity = 'h0B;
  localparam int unsigned RegErrorStatus = 'h0C;
  localparam int unsigned RegLinkStatus = 'h0D;
  localparam int unsigned RegPostedDropped = 'h0E;
  localparam int unsigned RegSequence = 'h0F;
  localparam int unsigned RegDmaBaseLow = 'h10;
  localparam int unsigned RegDmaBaseHigh = 'h11;
  localparam int unsigned RegDmaLimitLow = 'h12;
  localparam int unsigned RegDmaLimitHigh = 'h13;
  localparam int unsigned RegMsiBaseLow = 'h14;
  localparam int unsigned RegMsiBaseHigh = 'h15;
  localparam int unsigned RegMsiLimitLow = 'h16;
  localparam int unsigned RegMsiLimitHigh = 'h17;
  localparam int unsigned RegPartnerPosted = 'h18;
  localparam int unsigned RegPartnerNonPosted = 'h19;
  localparam int unsigned RegPartnerCompletion = 'h1A;
  localparam int unsigned RegRoundTrip = 'h1B;
  localparam int unsigned RegHeaderLog = 'h1C;
  localparam int unsigned HeaderLogWords = HeaderWidth / ApbDataWidth;
  localparam int unsigned RegErrorCount = 'h20;
  localparam int unsigned RegErrorSeverityHigh = 'h31;
  localparam int unsigned RegLaneControl = 'h32;
  localparam int unsigned RegLaneCommand = 'h33;
  localparam int unsigned RegRepairTime = 'h34;
  localparam int unsigned RegLaneError = 'h35;
  localparam int unsigned RegLaneRecovery = 'h36;
  localparam int unsigned RegLaneStatus = 'h37;
  localparam int unsigned RegLaneCorrected = 'h38;
  localparam int unsigned RegLast = RegLaneCorrected + LaneCount / 2 - 1;

  // Field limits
  localparam logic [2:0] SizeCodeMax = 3'd2;
  localparam logic [15:0] CplTimeoutMin = 16'd50;
  localparam logic [15:0] CplTimeoutMax = 16'd50000;

  localparam ikr_port_control_t ControlReset = '{
      enable: 1'b0,
      soft_reset: 1'b0,
      disable_link: 1'b0,
      release_port: 1'b0,
      max_payload: 3'd2,
      max_read_request: 3'd2,
      requester_id: '0,
      link_number: '0,
      dma_base: '1,
      dma_limit: '0,
      msi_base: '1,
      msi_limit: '0,
      write_fence: 1'b0,
      cpl_timeout_us: 16'd50000,
      starvation_timeout_us: 16'd10,
      ack_timeout: 16'd0,
      nak_timeout: 16'd0,
      nak_repeat: 8'd32,
      recovery_timeout: 16'd8000,
      recovery_run: 8'd8,
      flood_limit: 16'd16,
      error_mask: 17'h0_F800,
      error_severity: 34'h0_003B_FEA7,
      error_clear: '0,
      header_log_clear: 1'b0,
      max_width: WidthX8,
      repair_enable: 1'b1,
      repair_time_us: 16'd1000,
      lane_error_limit: 16'd1000,
      lane_error_window_us: 16'd100,
      run_recovery_limit: 4'd4,
      run_recovery_window_us: 16'd10000,
      stable_blocks: 8'd16,
      retrain: 1'b0,
      lane_counts_clear: 1'b0
  };

  function automatic logic [ApbDataWidth-1:0] merge_bytes(input logic [ApbDataWidth-1:0] old_value,
                                                          input logic [ApbDataWidth-1:0] new_value,
                                                          input logic [3:0] strobe);
    logic [ApbDataWidth-1:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  function automatic logic [2:0] clamp_size_code(input logic [2:0] code);
    return (code > SizeCodeMax) ? SizeCodeMax : code;
  endfunction

  function automatic logic [15:0] clamp_cpl_timeout(input logic [15:0] value);
    if (value < CplTimeoutMin) begin
      return CplTimeoutMin;
    end
    if (value > CplTimeoutMax) begin
      return CplTimeoutMax;
    end
    return value;
  endfunction

  // Fields where a write of 0 stores 1
  function automatic logic [15:0] at_least_one(input logic [15:0] value);
    return (value == '0) ? 16'd1 : value;
  endfunction

  function automatic logic [ApbDataWidth-1:0] credit_word(input ikr_credit_t credit);
    return {8'd0, credit.header, 4'd0, credit.data};
  endfunction

  // ---------------------------------------------------------------------------
  // Register view
  // ---------------------------------------------------------------------------
  ikr_port_control_t control_q;

  logic [ApbDataWidth-1:0] control_view;

  always_comb begin
    control_view = '0;
    unique case (int'(offset))
      RegControl: begin
        control_view[0] = control_q.enable;
        control_view[1] = control_q.soft_reset;
        control_view[2] = control_q.disable_link;
        control_view[3] = control_q.write_fence;
        control_view[6:4] = control_q.max_payload;
        control_view[10:8] = control_q.max_read_request;
      end
      RegIdentity: control_view = {8'd0, control_q.link_number, control_q.requester_id};
      RegCplTimeout: control_view[15:0] = control_q.cpl_timeout_us;
      RegStarvationTimeout: control_view[15:0] = control_q.starvation_timeout_us;
      RegAckTimeout: control_view[15:0] = control_q.ack_timeout;
      RegNakTimeout: control_view = {8'd0, control_q.nak_repeat, control_q.nak_timeout};
      RegRecoveryTimeout: control_view[15:0] = control_q.recovery_timeout;
      RegRecoveryRun: control_view[7:0] = control_q.recovery_run;
      RegFloodLimit: control_view[15:0] = control_q.flood_limit;
      RegErrorMask: control_view[ErrorCount-1:0] = control_q.error_mask;
      RegErrorSeverity: control_view = control_q.error_severity[31:0];
      RegDmaBaseLow: control_view = control_q.dma_base[31:0];
      RegDmaBaseHigh: control_view = control_q.dma_base[63:32];
      RegDmaLimitLow: control_view = control_q.dma_limit[31:0];
      RegDmaLimitHigh: control_view = control_q.dma_limit[63:32];
      RegMsiBaseLow: control_view = control_q.msi_base[31:0];
      RegMsiBaseHigh: control_view = control_q.msi_base[63:32];
      RegMsiLimitLow: control_view = control_q.msi_limit[31:0];
      RegMsiLimitHigh: control_view = control_q.msi_limit[63:32];
      RegErrorSeverityHigh: control_view[1:0] = control_q.error_severity[33:32];
      RegLaneControl: begin
        control_view[1:0]  = control_q.max_width;
        control_view[4]    = control_q.repair_enable;
        control_view[15:8] = control_q.stable_blocks;
      end
      RegRepairTime: control_view[15:0] = control_q.repair_time_us;
      RegLaneError: control_view = {control_q.lane_error_window_us, control_q.lane_error_limit};
      RegLaneRecovery: begin
        control_view[3:0]   = control_q.run_recovery_limit;
        control_view[31:16] = control_q.run_recovery_window_us;
      end
      default: ;
    endcase
  end

  function automatic logic [ApbDataWidth-1:0] status_value(input logic [OffsetWidth-1:0] word,
                                                           input ikr_port_status_t stat);
    logic [ApbDataWidth-1:0] value;
    value = '0;
    unique case (int'(word))
      RegErrorStatus: value[ErrorCount-1:0] = stat.error_status;
      RegLinkStatus: begin
        value[2:0] = stat.link_state;
        value[4]   = stat.link_up;
        value[5]   = stat.contained;
        value[6]   = stat.quiesced;
        value[7]   = stat.header_log_valid;
      end
      RegPostedDropped: value = stat.posted_dropped;
      RegSequence: value = {8'd0, stat.receive_expected, stat.replay_next, stat.replay_acked};
      RegPartnerPosted: value = credit_word(stat.partner_posted);
      RegPartnerNonPosted: value = credit_word(stat.partner_non_posted);
      RegPartnerCompletion: value = credit_word(stat.partner_completion);
      RegRoundTrip: value[15:0] = stat.round_trip;
      RegLaneStatus: begin
        value[1:0]   = stat.width;
        value[3:2]   = stat.group;
        value[5:4]   = stat.old_width;
        value[6]     = stat.lane_test;
        value[7]     = stat.long_test;
        value[15:8]  = stat.receive_mask;
        value[23:16] = stat.partner_mask;
        value[31:24] = stat.bad_lanes;
      end
      RegLaneCorrected, RegLaneCorrected + 1, RegLaneCorrected + 2, RegLaneCorrected + 3: begin
        value = {stat.lane_corrected[2*word[1:0]+1], stat.lane_corrected[2*word[1:0]]};
      end
      default: begin
        // Header log words in wire order, then the error counters
        if (int'(word) >= RegErrorCount && int'(word) < RegErrorCount + ErrorCount) begin
          for (int error = 0; error < ErrorCount; error++) begin
            if (int'(word) == RegErrorCount + error) value[15:0] = stat.error_counters[error];
          end
        end else if (int'(word) >= RegHeaderLog && int'(word) < RegHeaderLog + HeaderLogWords) begin
          unique case (word[1:0])
            2'd0: value = stat.header_log[127:96];
            2'd1: value = stat.header_log[95:64];
            2'd2: value = stat.header_log[63:32];
            default: value = stat.header_log[31:0];
          endcase
        end
      end
    endcase
    return value;
  endfunction

  // Every word up to the last lane counter is a register
  function automatic logic register_mapped(input logic [OffsetWidth-1:0] word);
    return int'(word) <= RegLast;
  endfunction

  assign read_data = control_view | status_value(offset, status);
  assign read_hit  = register_mapped(offset);

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  logic [ApbDataWidth-1:0] merged;
  logic [  ErrorCount-1:0] strobed;

  assign merged = merge_bytes(control_view, write_data, write_strobe);
  assign strobed = write_data[ErrorCount-1:0] & {write_strobe[2], {8{write_strobe[1]}}, {8{write_strobe[0]}}};

  // Cleared synchronously, because the fields' consumers are on other resets and must see them
  // change on clock edges only
  always_ff @(posedge clk) begin
    if (!sync_rst_n) begin
      control_q <= ControlReset;
    end else begin
      control_q.release_port <= 1'b0;
      control_q.header_log_clear <= 1'b0;
      control_q.error_clear <= '0;
      control_q.retrain <= 1'b0;
      control_q.lane_counts_clear <= 1'b0;

      if (write_valid) begin
        unique case (int'(offset))
          RegControl: begin
            control_q.enable <= merged[0];
            control_q.soft_reset <= merged[1];
            control_q.disable_link <= merged[2];
            control_q.write_fence <= merged[3];
            control_q.max_payload <= clamp_size_code(merged[6:4]);
            control_q.max_read_request <= clamp_size_code(merged[10:8]);
          end
          RegCommand: begin
            control_q.release_port <= strobed[0];
            control_q.header_log_clear <= strobed[1];
          end
          RegIdentity: begin
            control_q.requester_id <= merged[15:0];
            control_q.link_number  <= merged[23:16];
          end
          RegCplTimeout: control_q.cpl_timeout_us <= clamp_cpl_timeout(merged[15:0]);
          RegStarvationTimeout: control_q.starvation_timeout_us <= merged[15:0];
          RegAckTimeout: control_q.ack_timeout <= merged[15:0];
          RegNakTimeout: begin
            control_q.nak_timeout <= merged[15:0];
            control_q.nak_repeat  <= merged[23:16];
          end
          RegRecoveryTimeout: control_q.recovery_timeout <= merged[15:0];
          RegRecoveryRun: control_q.recovery_run <= merged[7:0];
          RegFloodLimit: control_q.flood_limit <= merged[15:0];
          RegErrorMask: control_q.error_mask <= merged[ErrorCount-1:0];
          RegErrorSeverity: control_q.error_severity[31:0] <= merged;
          RegErrorStatus: control_q.error_clear <= strobed[ErrorCount-1:0];
          RegDmaBaseLow: control_q.dma_base[31:0] <= merged;
          RegDmaBaseHigh: control_q.dma_base[63:32] <= merged;
          RegDmaLimitLow: control_q.dma_limit[31:0] <= merged;
          RegDmaLimitHigh: control_q.dma_limit[63:32] <= merged;
          RegMsiBaseLow: control_q.msi_base[31:0] <= merged;
          RegMsiBaseHigh: control_q.msi_base[63:32] <= merged;
          RegMsiLimitLow: control_q.msi_limit[31:0] <= merged;
          RegMsiLimitHigh: control_q.msi_limit[63:32] <= merged;
          RegErrorSeverityHigh: control_q.error_severity[33:32] <= merged[1:0];
          RegLaneControl: begin
            control_q.max_width <= (merged[1:0] == 2'd0) ? WidthX2 : ikr_width_e'(merged[1:0]);
            control_q.repair_enable <= merged[4];
            control_q.stable_blocks <= (merged[15:8] == '0) ? 8'd1 : merged[15:8];
          end
          RegLaneCommand: begin
            control_q.retrain <= strobed[0];
            control_q.lane_counts_clear <= strobed[1];
          end
          RegRepairTime: control_q.repair_time_us <= at_least_one(merged[15:0]);
          RegLaneError: begin
            control_q.lane_error_limit <= merged[15:0];
            control_q.lane_error_window_us <= at_least_one(merged[31:16]);
          end
          RegLaneRecovery: begin
            control_q.run_recovery_limit <= merged[3:0];
            control_q.run_recovery_window_us <= at_least_one(merged[31:16]);
          end
          default: ;
        endcase
      end
    end
  end

  assign control = control_q;

`ifndef SYNTHESIS
  // Pulses last one cycle
  a_release_pulse :
  assert property (@(posedge clk) disable iff (sync_rst_n !== 1'b1)
      control_q.release_port |=> !control_q.release_port);
  a_clear_pulse :
  assert property (@(posedge clk) disable iff (sync_rst_n !== 1'b1)
      (|control_q.error_clear) |=> (control_q.error_clear == '0));
  a_lane_command_pulses :
  assert property (@(posedge clk) disable iff (sync_rst_n !== 1'b1)
      control_q.retrain || control_q.lane_counts_clear |=> !control_q.retrain
      && !control_q.lane_counts_clear);
  a_log_clear_pulse :
  assert property (@(posedge clk) disable iff (sync_rst_n !== 1'b1)
      control_q.header_log_clear |=> !control_q.header_log_clear);

  // Size codes and timeout stay in range
  a_size_codes :
  assert property (@(posedge clk) disable iff (sync_rst_n !== 1'b1)
      control_q.max_payload <= SizeCodeMax && control_q.max_read_request <= SizeCodeMax);
  a_lane_fields_nonzero :
  assert property (@(posedge clk) disable iff (sync_rst_n !== 1'b1)
      control_q.max_width != WidthNone && control_q.stable_blocks != '0
      && control_q.repair_time_us != '0 && control_q.lane_error_window_us != '0
      && control_q.run_recovery_window_us != '0);
  a_reset_values :
  assert property (@(posedge clk) !sync_rst_n |=> control_q == ControlReset);
  a_cpl_timeout_range :
  assert property (@(posedge clk) disable iff (sync_rst_n !== 1'b1)
      control_q.cpl_timeout_us >= CplTimeoutMin && control_q.cpl_timeout_us <= CplTimeoutMax);
`endif

endmodule
