// Error status, counters, first-error header log and containment of one port.
// Reports from the port's units are merged and registered, then counted and, unless masked, set
// status, fill the header log and start containment when uncorrectable. A release while contained
// waits for the bridges and the tracker to go idle, then pulses release_reset to restart the port.
module ikr_error_unit
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter int unsigned ReportCount = 7
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic tick_us,
    input ikr_error_report_t [ReportCount-1:0] reports,
    input logic port_in_reset,
    input logic master_idle,
    input logic tracker_idle,
    input logic host_idle,
    output logic contained,
    output logic release_reset,
    output logic [ErrorCount-1:0] error_status,
    output logic header_log_valid,
    output logic [HeaderWidth-1:0] header_log,
    output logic [ErrorCount-1:0][15:0] error_counters,
    output logic quiesced,
    output logic irq
);

  localparam int unsigned CounterWidth = 16;
  localparam int unsigned ReleaseCycles = 4;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned ReleaseCountWidth = $clog2(ReleaseCycles);
  localparam int unsigned SettleCountWidth = $clog2(SettleCycles);

  typedef enum logic [1:0] {
    ContainIdle,
    ContainActive,
    ContainRelease
  } contain_state_e;

  // ---------------------------------------------------------------------------
  // Merge reports
  // ---------------------------------------------------------------------------
  logic [ErrorCount-1:0] events_merged;
  logic header_offered;
  logic [HeaderWidth-1:0] header_selected;

  always_comb begin
    events_merged   = '0;
    header_offered  = 1'b0;
    header_selected = '0;
    for (int source = ReportCount - 1; source >= 0; source--) begin
      events_merged = events_merged | reports[source].events;
      // Lowest report index wins
      if (reports[source].header_valid && |(reports[source].events & ~control.error_mask)) begin
        header_offered  = 1'b1;
        header_selected = reports[source].header;
      end
    end
  end

  logic [ErrorCount-1:0] events_q;
  logic header_offered_q;
  logic [HeaderWidth-1:0] header_selected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
      header_offered_q <= 1'b0;
    end else begin
      events_q <= events_merged;
      header_offered_q <= header_offered;
    end
  end

  always_ff @(posedge clk) begin
    if (header_offered) begin
      header_selected_q <= header_selected;
    end
  end

  // ---------------------------------------------------------------------------
  // Status, severity and interrupt
  // ---------------------------------------------------------------------------
  logic [ErrorCount-1:0] unmasked;
  logic [ErrorCount-1:0] uncorrectable_errors;
  logic uncorrectable;
  logic [ErrorCount-1:0] status_q;
  logic [ErrorCount-1:0] status_next;
  logic irq_q;

  for (genvar error = 0; error < ErrorCount; error++) begin : g_severity
    assign uncorrectable_errors[error] =
        (control.error_severity[2*error+:2] == SeverityUncorrectable);
  end

  assign unmasked = events_q & ~control.error_mask;
  assign uncorrectable = |(unmasked & uncorrectable_errors);

  // A new event beats a clear in the same cycle
  assign status_next = (status_q & ~control.error_clear) | unmasked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      status_q <= status_next;
      irq_q <= |(status_next & ~control.error_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [ErrorCount-1:0][CounterWidth-1:0] counters_q;

  for (genvar error = 0; error < ErrorCount; error++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counters_q[error] <= '0;
      end else if (events_q[error] && counters_q[error] != '1) begin
        counters_q[error] <= counters_q[error] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First-error header log
  // ---------------------------------------------------------------------------
  logic log_valid_q;
  logic [HeaderWidth-1:0] log_q;
  logic log_take;

  assign log_take = header_offered_q && (!log_valid_q || control.header_log_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
      log_q <= '0;
    end else if (log_take) begin
      log_valid_q <= 1'b1;
      log_q <= header_selected_q;
    end else if (control.header_log_clear) begin
      log_valid_q <= 1'b0;
      log_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Containment and release
  // ---------------------------------------------------------------------------
  contain_state_e state_q;
  logic [SettleCountWidth-1:0] settle_q;
  logic [ReleaseCountWidth-1:0] release_count_q;
  logic release_pending_q;
  logic recontain_q;
  logic quiesced_q;
  logic settled;

  assign settled = (settle_q == SettleCountWidth'(SettleCycles - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ContainIdle;
      settle_q <= '0;
      release_count_q <= '0;
      release_pending_q <= 1'b0;
      recontain_q <= 1'b0;
      quiesced_q <= 1'b0;
    end else begin
      unique case (state_q)
        ContainIdle: begin
          if (uncorrectable) begin
            state_q <= ContainActive;
            settle_q <= '0;
            release_pending_q <= 1'b0;
          end
        end

        ContainActive: begin
          if (!settled) begin
            settle_q <= settle_q + 1'b1;
          end
          if (control.release_port) begin
            release_pending_q <= 1'b1;
          end
          quiesced_q <= settled && master_idle && tracker_idle && host_idle;

          // Release acts once quiesced, and a release written before that waits
          if (quiesced_q && (release_pending_q || control.release_port)) begin
            state_q <= ContainRelease;
            release_count_q <= '0;
            release_pending_q <= 1'b0;
            recontain_q <= 1'b0;
            quiesced_q <= 1'b0;
          end
        end

        ContainRelease: begin
          release_count_q <= release_count_q + 1'b1;
          if (uncorrectable) begin
            recontain_q <= 1'b1;
          end
          if (release_count_q == ReleaseCountWidth'(ReleaseCycles - 1)) begin
            if (recontain_q || uncorrectable) begin
              state_q  <= ContainActive;
              settle_q <= '0;
            end else begin
              state_q <= ContainIdle;
            end
          end
        end

        default: state_q <= ContainIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign contained = (state_q != ContainIdle);
  assign release_reset = (state_q == ContainRelease);
  assign quiesced = quiesced_q;
  assign error_status = status_q;
  assign header_log_valid = log_valid_q;
  assign header_log = log_q;
  assign error_counters = counters_q;
  assign irq = irq_q;

  // Only the error fields of control are used, neither the tick nor the build matters, and the
  // port reset is only checked by an assertion
  logic unused_inputs;
  assign unused_inputs = ^{control, tick_us, Cfg.fec_enable, port_in_reset};

`ifndef SYNTHESIS
  // Header log stays locked until cleared
  a_log_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (log_valid_q && !control.header_log_clear) |=> (log_valid_q && $stable(
      log_q
  )));
  a_log_fill_needs_offer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      log_valid_q
  ) |-> $past(
      header_offered_q
  ));

  // Containment
  a_quiesced_contained :
  assert property (@(posedge clk) disable iff (!rst_n) quiesced |-> contained);
  a_release_contained :
  assert property (@(posedge clk) disable iff (!rst_n) release_reset |-> contained);
  a_contain_ends_by_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(contained) |-> $past(release_reset));
  a_contain_ends_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(contained) |-> port_in_reset);
  a_release_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      release_reset
  ) |-> release_reset [* ReleaseCycles] ##1 !release_reset);
  a_release_after_quiesced :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(release_reset) |-> $past(quiesced));
  a_uncorrectable_contains :
  assert property (@(posedge clk) disable iff (!rst_n) uncorrectable |=> contained);

  // Status and interrupt
  a_status_from_event :
  assert property (@(posedge clk) disable iff (!rst_n) (status_q & ~$past(
      status_q
  )) == (status_q & ~$past(
      status_q
  ) & $past(
      unmasked
  )));
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(status_q & ~$past(
      control.error_mask
  )));
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {ContainIdle, ContainActive, ContainRelease});
`endif

endmodule
