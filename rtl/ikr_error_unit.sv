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

  assign contained = '0;
  assign release_reset = '0;
  assign error_status = '0;
  assign header_log_valid = '0;
  assign header_log = '0;
  assign error_counters = '0;
  assign quiesced = '0;
  assign irq = '0;

endmodule
