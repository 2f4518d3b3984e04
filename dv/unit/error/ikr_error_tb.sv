`timescale 1ns / 10ps
// Error unit test: status, mask, severity, counters, header log, interrupt, containment, release
module ikr_error_tb;
  import ikr_pkg::*;

  localparam int R = 7;
  logic clk = 0;
  logic rst_n;
  ikr_port_control_t control;
  logic tick_us = 0;
  ikr_error_report_t [R-1:0] reports;
  logic port_in_reset;
  logic master_idle, tracker_idle, host_idle;
  logic contained, release_reset;
  logic [ErrorCount-1:0] error_status;
  logic header_log_valid;
  logic [HeaderWidth-1:0] header_log;
  logic [ErrorCount-1:0][15:0] error_counters;
  logic quiesced, irq;
  logic port_rst_n;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;

  ikr_reset_sync u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .hold(control.soft_reset || release_reset),
      .rst_n_out(port_rst_n)
  );
  assign port_in_reset = !port_rst_n;

  ikr_error_unit #(.ReportCount(R)) dut (.*);

  // release_reset length and contained fall
  int   release_cycles;
  int   contained_fall_count;
  logic contained_d;
  always @(posedge clk) begin
    if (release_reset && rst_n) release_cycles++;
    contained_d <= contained;
    if (contained_d && !contained) contained_fall_count++;
  end

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      $error("%s", what);
      errors++;
    end
  endtask

  task automatic pulse(input int source, input int error, input bit with_header = 0,
                       input logic [127:0] header = '0);
    @(negedge clk);
    reports[source].events[error] = 1'b1;
    reports[source].header_valid = with_header;
    reports[source].header = header;
    @(negedge clk);
    reports = '0;
  endtask

  task automatic control_pulse(input string which, input logic [ErrorCount-1:0] bits = '0);
    @(negedge clk);
    if (which == "release") control.release_port = 1;
    if (which == "log") control.header_log_clear = 1;
    if (which == "clear") control.error_clear = bits;
    @(negedge clk);
    control.release_port = 0;
    control.header_log_clear = 0;
    control.error_clear = '0;
  endtask

  task automatic settle(int cycles = 3);
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    control = '0;
    control.error_mask = 17'h0_F800;
    control.error_severity = 34'h0_003B_FEA7;
    reports = '0;
    master_idle = 0;
    tracker_idle = 0;
    host_idle = 0;
    rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    settle();
    check(error_status == 0 && !irq && !contained && !header_log_valid && error_counters == '0,
          "reset state");

    // latency: visible two cycles after the pulse
    @(negedge clk);
    reports[5].events[ErrCplTimeout] = 1;
    @(negedge clk);
    reports = '0;
    check(error_status == 0, "status too early");
    @(negedge clk);
    check(error_status[ErrCplTimeout] && irq && error_counters[ErrCplTimeout] == 1,
          "non-fatal status, irq, count after two cycles");
    check(!contained, "non-fatal does not contain");

    // masked error counts only
    pulse(0, ErrFecCorrected);
    settle();
    check(error_counters[ErrFecCorrected] == 1 && !error_status[ErrFecCorrected], "masked error");

    // header log first error, locked
    pulse(4, ErrUnsupportedRequest, 1, 128'h1111);
    settle();
    check(header_log_valid && header_log == 128'h1111, "first header logged");
    pulse(4, ErrUnsupportedRequest, 1, 128'h2222);
    settle();
    check(header_log == 128'h1111, "log locked");
    control_pulse("log");
    settle();
    check(!header_log_valid && header_log == 0, "log cleared");

    // lowest report index wins, masked report ignored
    @(negedge clk);
    reports[5].events[ErrUnexpectedCpl] = 1;
    reports[5].header_valid = 1;
    reports[5].header = 128'h5555;
    reports[3].events[ErrUnexpectedCpl] = 1;
    reports[3].header_valid = 1;
    reports[3].header = 128'h3333;
    reports[1].events[ErrReplay] = 1;  // masked by default
    reports[1].header_valid = 1;
    reports[1].header = 128'h1010;
    @(negedge clk);
    reports = '0;
    settle();
    check(header_log == 128'h3333, "priority of reports");
    check(error_counters[ErrUnexpectedCpl] == 1, "same error twice in a cycle counts once");

    // clear and new header in the same cycle keep the new one
    @(negedge clk);
    reports[4].events[ErrMalformed] = 0;
    reports[4].events[ErrUnsupportedRequest] = 1;
    reports[4].header_valid = 1;
    reports[4].header = 128'h4444;
    @(negedge clk);
    reports = '0;
    control.header_log_clear = 1;
    @(negedge clk);
    control.header_log_clear = 0;
    settle();
    check(header_log_valid && header_log == 128'h4444, "clear with new header");

    // write one to clear, event in the same cycle wins
    control_pulse("clear", 16'h0010);
    settle();
    check(!error_status[ErrCplTimeout], "W1C");
    check(irq, "irq still high from other bits");
    @(negedge clk);
    reports[5].events[ErrCplStatus] = 1;
    @(negedge clk);
    reports = '0;
    control.error_clear = 16'h0008;
    @(negedge clk);
    control.error_clear = 0;
    settle();
    check(error_status[ErrCplStatus], "event beats clear");
    control_pulse("clear", '1);
    settle();
    check(error_status == 0 && !irq, "all cleared, irq low");

    // width change: correctable and unmasked at reset, so status and interrupt but no containment
    pulse(2, ErrWidthChange);
    settle();
    check(error_status == 17'h1_0000 && irq && error_counters[ErrWidthChange] == 1 && !contained,
          "width change sets status 16 and irq");
    control_pulse("clear", 17'h0_FFFF);
    settle();
    check(error_status[ErrWidthChange], "bits 15:0 leave status 16");
    control_pulse("clear", 17'h1_0000);
    settle();
    check(error_status == 0 && !irq, "W1C of status 16");
    @(negedge clk);
    control.error_mask[ErrWidthChange] = 1;
    pulse(2, ErrWidthChange);
    settle();
    check(error_status == 0 && !irq && error_counters[ErrWidthChange] == 2, "masked width change");
    control.error_mask = 17'h0_F800;

    // masking a set bit drops irq
    pulse(5, ErrCplLength);
    settle();
    check(irq, "irq on");
    @(negedge clk);
    control.error_mask[ErrCplLength] = 1;
    settle();
    check(!irq && error_status[ErrCplLength], "mask drops irq, keeps status");
    control.error_mask = 17'h0_F800;
    control_pulse("clear", '1);

    // release while not contained is ignored
    control_pulse("release");
    settle(8);
    check(release_cycles == 0 && !contained, "release ignored when not contained");

    // containment, held release, quiesce, release sequence
    pulse(4, ErrMalformed, 1, 128'hBAD);
    @(negedge clk);
    check(contained, "contained two cycles after");
    control_pulse("release");
    settle(20);
    check(contained && !quiesced && release_cycles == 0, "release held while busy");
    master_idle  = 1;
    tracker_idle = 1;
    settle(5);
    check(!quiesced, "host still busy");
    host_idle = 1;
    wait (release_reset);
    check(quiesced || contained, "release after quiesced");
    wait (!contained);
    @(negedge clk);
    check(release_cycles == 4, $sformatf("release length %0d", release_cycles));
    check(port_in_reset, "still in port reset after containment ends");
    settle(4);
    check(!port_in_reset && !contained, "port out of reset");
    check(error_status[ErrMalformed] && error_counters[ErrMalformed] == 1, "status survives");

    // release written after quiesced acts at once
    release_cycles = 0;
    control.error_severity[2*ErrCplTimeout+:2] = SeverityUncorrectable;
    pulse(5, ErrCplTimeout);
    settle(8);
    check(contained && quiesced, "severity reprogrammed contains, quiesced");
    control_pulse("release");
    settle(10);
    check(!contained && release_cycles == 4, "immediate release");

    // uncorrectable during release keeps containment
    release_cycles = 0;
    pulse(6, ErrAdmissionTimeout);
    settle(8);
    control_pulse("release");
    wait (release_reset);
    @(negedge clk);
    reports[6].events[ErrAdmissionTimeout] = 1;
    @(negedge clk);
    reports = '0;
    settle(10);
    check(contained && release_cycles == 4, "recontained after release");
    control_pulse("release");
    settle(12);
    check(!contained, "second release");

    // error 16 made uncorrectable through bits 33:32 of the severity vector contains
    release_cycles = 0;
    control.error_severity[33:32] = SeverityUncorrectable;
    pulse(1, ErrWidthChange);
    settle(8);
    check(contained && quiesced, "uncorrectable width change contains");
    control.error_severity[33:32] = SeverityCorrectable;
    control_pulse("release");
    settle(12);
    check(!contained && release_cycles == 4, "release after width change");

    // non-fatal severity for a normally uncorrectable error
    control.error_severity[2*ErrMalformed+:2] = SeverityNonFatal;
    pulse(4, ErrMalformed);
    settle();
    check(!contained, "downgraded");

    // masked uncorrectable does not contain
    control.error_mask[ErrSurpriseDown] = 1;
    pulse(2, ErrSurpriseDown);
    settle();
    check(!contained && !error_status[ErrSurpriseDown], "masked uncorrectable");

    // saturating counter
    @(negedge clk);
    reports[0].events[ErrFlitUncorrectable] = 1;
    repeat (65540) @(negedge clk);
    reports = '0;
    settle();
    check(error_counters[ErrFlitUncorrectable] == 16'hFFFF, "saturation");

    // reset mid-containment
    pulse(3, ErrCreditOverflow);
    settle();
    check(contained, "contained before reset");
    rst_n = 0;
    @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    check(!contained && error_status == 0 && error_counters == '0 && !header_log_valid,
          "rst_n clears the unit");

    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $error("%s failed", "ikr_error_tb");
    $finish;
  end
endmodule
