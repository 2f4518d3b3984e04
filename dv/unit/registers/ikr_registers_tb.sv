// Register file test: reset values, strobes, holes, pulses, clamps, status view, presetn
`timescale 1ns / 10ps
module ikr_registers_tb;
  import ikr_pkg::*;

  logic clk = 0;
  logic presetn;
  logic psel, penable, pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready, pslverr;
  ikr_port_control_t [1:0] port_control;
  ikr_port_status_t [1:0] port_status;
  ikr_host_control_t host_control;
  int errors = 0;
  int checks = 0;

  always #1 clk = ~clk;

  ikr_apb_registers dut (.*);

  // pulse monitors
  int release_pulses[2], log_clear_pulses[2], retrain_pulses[2], counts_clear_pulses[2];
  logic [16:0] clear_seen[2];
  always @(posedge clk)
    for (int p = 0; p < 2; p++) begin
      if (!presetn) continue;
      if (port_control[p].release_port) release_pulses[p]++;
      if (port_control[p].header_log_clear) log_clear_pulses[p]++;
      if (port_control[p].retrain) retrain_pulses[p]++;
      if (port_control[p].lane_counts_clear) counts_clear_pulses[p]++;
      if (port_control[p].error_clear != 0) clear_seen[p] = port_control[p].error_clear;
    end

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits = 0;
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1;
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > 4) begin
        $error("no pready");
        errors++;
        break;
      end
    end
    if (waits != 0) begin
      $error("wait state on %h", addr);
      errors++;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #0.1;
    psel = 0;
    penable = 0;
  endtask

  task automatic check_read(input logic [15:0] addr, input logic [31:0] expected,
                            input logic expect_err = 0);
    logic [31:0] r;
    logic e;
    checks++;
    apb(0, addr, 0, 0, r, e);
    if (r !== expected || e !== expect_err) begin
      $error("read %h: got %h err %b, expected %h err %b", addr, r, e, expected, expect_err);
      errors++;
    end
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input logic expect_err = 0);
    logic [31:0] r;
    logic e;
    checks++;
    apb(1, addr, data, strb, r, e);
    if (e !== expect_err) begin
      $error("write %h err %b", addr, e);
      errors++;
    end
  endtask

  // reset values written from the register chapter
  typedef struct {
    logic [15:0] offset;
    logic [31:0] value;
  } reg_t;
  reg_t global_reset[] = '{
      '{16'h000, 32'h494B_0100},
      '{16'h004, 32'h0080_0302},
      '{16'h010, 32'hFFFF_FFFF},
      '{16'h014, 32'hFFFF_FFFF},
      '{16'h018, 0},
      '{16'h01C, 0},
      '{16'h020, 32'hFFFF_FFFF},
      '{16'h024, 32'hFFFF_FFFF},
      '{16'h028, 0},
      '{16'h02C, 0},
      '{16'h030, 0},
      '{16'h034, 0},
      '{16'h038, 3200}
  };
  reg_t port_reset[] = '{
      '{16'h000, 32'h0000_0220},
      '{16'h004, 0},
      '{16'h008, 0},
      '{16'h00C, 50000},
      '{16'h010, 10},
      '{16'h014, 0},
      '{16'h018, 32 << 16},
      '{16'h01C, 8000},
      '{16'h020, 8},
      '{16'h024, 16},
      '{16'h028, 32'hF800},
      '{16'h02C, 32'h003B_FEA7},
      '{16'h040, 32'hFFFF_FFFF},
      '{16'h044, 32'hFFFF_FFFF},
      '{16'h048, 0},
      '{16'h04C, 0},
      '{16'h050, 32'hFFFF_FFFF},
      '{16'h054, 32'hFFFF_FFFF},
      '{16'h058, 0},
      '{16'h05C, 0},
      '{16'h0C4, 0},
      '{16'h0C8, 32'h0000_1013},
      '{16'h0CC, 0},
      '{16'h0D0, 1000},
      '{16'h0D4, (100 << 16) | 1000},
      '{16'h0D8, (10000 << 16) | 4}
  };

  task automatic check_resets();
    foreach (global_reset[i]) check_read(global_reset[i].offset, global_reset[i].value);
    for (int p = 0; p < 2; p++)
      foreach (port_reset[i])
        check_read(16'h100 * (p + 1) + port_reset[i].offset, port_reset[i].value);
  endtask

  initial begin
    logic [31:0] r;
    logic e;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    port_status = '0;
    presetn = 0;
    repeat (3) @(posedge clk);
    #0.1 presetn = 1;

    // reset values, port control outputs
    check_resets();
    if (port_control[0].enable !== 0 || port_control[1].max_payload !== 2
        || host_control.admission_timeout !== 3200 || host_control.mmio_base[1] !== '1)
      begin
      $error("control outputs at reset");
      errors++;
    end

    // status registers of the lane block follow the port status
    for (int p = 1; p <= 2; p++) begin
      check_read(16'h100 * p + 16'h0C0, 0);
      check_read(16'h100 * p + 16'h0DC, 0);
      for (int i = 0; i < 4; i++) check_read(16'h100 * p + 16'h0E0 + 16'(4 * i), 0);
    end

    // holes and out of map
    check_read(16'h008, 0, 1);
    check_read(16'h03C, 0, 1);
    check_read(16'h16C, 0);
    check_read(16'h26C, 0);
    check_read(16'h1F0, 0, 1);
    check_read(16'h1F4, 0, 1);
    check_read(16'h2F8, 0, 1);
    check_read(16'h1FC, 0, 1);
    check_read(16'h300, 0, 1);
    check_read(16'hFFFC, 0, 1);
    write(16'h2F0, 32'h1234, 4'hF, 1);
    write(16'h400, 32'h1234, 4'hF, 1);
    write(16'h2C0, 32'h1234, 4'hF, 0);
    write(16'h2DC, 32'h1234, 4'hF, 0);
    write(16'h2E4, 32'h1234, 4'hF, 0);
    check_read(16'h2C0, 0);
    check_read(16'h2DC, 0);
    check_read(16'h2E4, 0);

    // full and partial writes
    write(16'h110, 32'h0001_2345);
    check_read(16'h110, 32'h0000_2345);
    write(16'h110, 32'hAABB_CCDD, 4'b0010);
    check_read(16'h110, 32'h0000_CC45);
    if (port_control[0].starvation_timeout_us !== 16'hCC45) begin
      $error("starv");
      errors++;
    end
    check_read(16'h210, 10);
    write(16'h144, 32'h8765_4321);
    write(16'h140, 32'h0000_1000);
    if (port_control[0].dma_base !== 64'h8765_4321_0000_1000) begin
      $error("dma base %h", port_control[0].dma_base);
      errors++;
    end
    write(16'h01C, 32'h0000_0001);
    write(16'h018, 32'hFFFF_FFFF, 4'b0011);
    if (host_control.mmio_limit[0] !== 64'h0000_0001_0000_FFFF) begin
      $error("mmio limit %h", host_control.mmio_limit[0]);
      errors++;
    end
    write(16'h028, 32'h0000_0020);
    if (host_control.mmio_limit[1] !== 64'h20) begin
      $error("mmio1 limit");
      errors++;
    end
    write(16'h030, 32'hFFFF_FFFF);
    check_read(16'h030, 32'hE000_0000);
    write(16'h038, 32'hFFFF_0400);
    check_read(16'h038, 32'h0000_0400);
    write(16'h208, 32'hFF5A_0123);
    check_read(16'h208, 32'h005A_0123);
    if (port_control[1].link_number !== 8'h5A || port_control[1].requester_id !== 16'h0123) begin
      $error("identity");
      errors++;
    end

    // read-only registers ignore writes without error
    write(16'h000, 32'h0);
    check_read(16'h000, 32'h494B_0100);
    write(16'h134, 32'hFFFF_FFFF);

    // clamps
    write(16'h100, 32'h0000_0771);
    check_read(16'h100, 32'h0000_0221);
    write(16'h100, 32'h0000_0015);
    check_read(16'h100, 32'h0000_0015);
    if (!port_control[0].enable || !port_control[0].disable_link || port_control[0].max_payload != 1)
      begin
      $error("control bits");
      errors++;
    end
    write(16'h10C, 32'd7);
    check_read(16'h10C, 50);
    write(16'h10C, 32'd60000);
    check_read(16'h10C, 50000);
    write(16'h10C, 32'd1234);
    check_read(16'h10C, 1234);

    // NAK_TIMEOUT zero is automatic, not off, and stays writable
    write(16'h218, 32'h0020_0190);
    check_read(16'h218, 32'h0020_0190);
    write(16'h218, 32'h0000_0000, 4'b0011);
    check_read(16'h218, 32'h0020_0000);
    if (port_control[1].nak_timeout !== 16'd0 || port_control[1].nak_repeat !== 8'd32) begin
      $error("NAK timeout %0d repeat %0d", port_control[1].nak_timeout, port_control[1].nak_repeat);
      errors++;
    end

    // ACK_TIMEOUT zero selects the automatic timeout and stays writable
    write(16'h114, 32'h0000_0400);
    check_read(16'h114, 32'h0000_0400);
    write(16'h114, 32'h0000_0000);
    check_read(16'h114, 32'h0);

    // error 16: mask, severity and status clear at bit 16
    write(16'h128, 32'hFFFF_FFFF);
    check_read(16'h128, 32'h0001_FFFF);
    write(16'h128, 32'h0000_0000, 4'b0100);
    check_read(16'h128, 32'h0000_FFFF);
    if (port_control[0].error_mask !== 17'h0_FFFF) begin
      $error("error mask %h", port_control[0].error_mask);
      errors++;
    end
    write(16'h128, 32'h0000_F800);
    write(16'h1C4, 32'hFFFF_FFFE);
    check_read(16'h1C4, 32'h0000_0002);
    check_read(16'h12C, 32'h003B_FEA7);
    write(16'h1C4, 32'h0000_0003, 4'b0000);
    check_read(16'h1C4, 32'h0000_0002);
    if (port_control[0].error_severity !== 34'h2_003B_FEA7 || port_control[1].error_severity !== 34'h0_003B_FEA7)
      begin
      $error("error severity %h", port_control[0].error_severity);
      errors++;
    end
    write(16'h12C, 32'h0000_0000);
    check_read(16'h1C4, 32'h0000_0002);
    write(16'h12C, 32'h003B_FEA7);
    write(16'h1C4, 32'h0);

    // LANE_CONTROL: MAX_WIDTH and STABLE_BLOCKS store 1 for 0
    write(16'h1C8, 32'h0000_0000);
    check_read(16'h1C8, 32'h0000_0101);
    if (port_control[0].max_width !== WidthX2 || port_control[0].repair_enable !== 0
        || port_control[0].stable_blocks !== 8'd1) begin
      $error("lane control after 0");
      errors++;
    end
    write(16'h1C8, 32'hFFFF_FFFF);
    check_read(16'h1C8, 32'h0000_FF13);
    write(16'h1C8, 32'h0000_2012);
    check_read(16'h1C8, 32'h0000_2012);
    if (port_control[0].max_width !== WidthX4 || port_control[0].repair_enable !== 1
        || port_control[0].stable_blocks !== 8'h20 || port_control[1].max_width !== WidthX8) begin
      $error("lane control fields");
      errors++;
    end
    write(16'h1C8, 32'h0000_0001, 4'b0001);
    check_read(16'h1C8, 32'h0000_2001);
    write(16'h1C8, 32'h0000_1013);

    // REPAIR_TIME, LANE_ERROR and LANE_RECOVERY: the windows and the repair time store 1 for 0
    write(16'h2D0, 32'h0001_2345);
    check_read(16'h2D0, 32'h0000_2345);
    write(16'h2D0, 32'h0);
    check_read(16'h2D0, 32'h0000_0001);
    write(16'h2D4, 32'h0);
    check_read(16'h2D4, 32'h0001_0000);
    if (port_control[1].lane_error_limit !== 16'd0 || port_control[1].lane_error_window_us !== 16'd1)
      begin
      $error("lane error fields");
      errors++;
    end
    write(16'h2D4, 32'h1234_5678);
    check_read(16'h2D4, 32'h1234_5678);
    write(16'h2D8, 32'hFFFF_FFFF);
    check_read(16'h2D8, 32'hFFFF_000F);
    write(16'h2D8, 32'h0);
    check_read(16'h2D8, 32'h0001_0000);
    write(16'h2D8, 32'h0003_0002);
    check_read(16'h2D8, 32'h0003_0002);
    if (port_control[1].run_recovery_limit !== 4'd2 || port_control[1].run_recovery_window_us !== 16'd3
        || port_control[1].repair_time_us !== 16'd1) begin
      $error("lane recovery fields");
      errors++;
    end

    // LANE_COMMAND pulses, reads as zero
    write(16'h1CC, 32'h1);
    write(16'h2CC, 32'h2);
    write(16'h2CC, 32'h3, 4'b0000);
    write(16'h1CC, 32'h3);
    repeat (2) @(posedge clk);
    if (retrain_pulses[0] != 2 || retrain_pulses[1] != 0 || counts_clear_pulses[0] != 1
        || counts_clear_pulses[1] != 1) begin
      $error("lane command pulses %0d %0d %0d %0d", retrain_pulses[0], retrain_pulses[1],
             counts_clear_pulses[0], counts_clear_pulses[1]);
      errors++;
    end
    check_read(16'h1CC, 0);

    // pulses
    write(16'h104, 32'h1);
    write(16'h204, 32'h2);
    write(16'h204, 32'h3, 4'b0000);
    repeat (2) @(posedge clk);
    if (release_pulses[0] != 1 || release_pulses[1] != 0 || log_clear_pulses[1] != 1
        || log_clear_pulses[0] != 0) begin
      $error("pulses %0d %0d %0d %0d", release_pulses[0], release_pulses[1], log_clear_pulses[0],
             log_clear_pulses[1]);
      errors++;
    end
    check_read(16'h104, 0);
    write(16'h130, 32'hFFFF_A5A5, 4'b0001);
    repeat (2) @(posedge clk);
    if (clear_seen[0] !== 17'h0_00A5) begin
      $error("clear %h", clear_seen[0]);
      errors++;
    end
    write(16'h130, 32'hFFFF_FFFF, 4'b0100);
    repeat (2) @(posedge clk);
    if (clear_seen[0] !== 17'h1_0000) begin
      $error("clear of error 16 %h", clear_seen[0]);
      errors++;
    end

    // status view
    port_status[1].link_state = LinkRecovery;
    port_status[1].link_up = 0;
    port_status[1].contained = 1;
    port_status[1].quiesced = 1;
    port_status[1].header_log_valid = 1;
    port_status[1].error_status = 17'h1_8421;
    port_status[1].header_log = 128'h0011_2233_4455_6677_8899_AABB_CCDD_EEFF;
    for (int i = 0; i < 17; i++) port_status[1].error_counters[i] = 16'(16'h1000 + i * 3);
    port_status[1].width = WidthX4;
    port_status[1].group = 2'd1;
    port_status[1].old_width = WidthX8;
    port_status[1].lane_test = 1;
    port_status[1].long_test = 0;
    port_status[1].receive_mask = 8'hF0;
    port_status[1].partner_mask = 8'h7E;
    port_status[1].bad_lanes = 8'h81;
    for (int i = 0; i < 8; i++) port_status[1].lane_corrected[i] = 16'(16'hC000 + i);
    port_status[1].posted_dropped = 32'hDEAD_BEEF;
    port_status[1].partner_posted = '{header: 8'h40, data: 12'h7C0};
    port_status[1].partner_non_posted = '{header: 8'h20, data: 12'h001};
    port_status[1].partner_completion = '{header: 8'h00, data: 12'h000};
    port_status[1].replay_acked = 8'h11;
    port_status[1].replay_next = 8'h22;
    port_status[1].receive_expected = 8'h33;
    port_status[1].round_trip = 16'hA5C3;
    check_read(16'h234, 32'h0000_00E4);
    check_read(16'h230, 32'h0001_8421);
    check_read(16'h238, 32'hDEAD_BEEF);
    check_read(16'h23C, 32'h0033_2211);
    check_read(16'h260, 32'h0040_07C0);
    check_read(16'h264, 32'h0020_0001);
    check_read(16'h268, 32'h0);
    check_read(16'h26C, 32'h0000_A5C3);
    check_read(16'h16C, 32'h0);
    write(16'h26C, 32'hFFFF_FFFF);
    check_read(16'h26C, 32'h0000_A5C3);
    check_read(16'h270, 32'h0011_2233);
    check_read(16'h274, 32'h4455_6677);
    check_read(16'h278, 32'h8899_AABB);
    check_read(16'h27C, 32'hCCDD_EEFF);
    for (int i = 0; i < 16; i++) check_read(16'h280 + 4 * i, 16'h1000 + i * 3);
    check_read(16'h2C0, 16'h1000 + 16 * 3);
    check_read(16'h1C0, 32'h0);
    check_read(16'h2DC, 32'h817E_F076);
    check_read(16'h1DC, 32'h0);
    for (int i = 0; i < 4; i++)
    check_read(16'h2E0 + 4 * i, {16'hC001 + 16'(2 * i), 16'hC000 + 16'(2 * i)});
    check_read(16'h134, 32'h0);

    // presetn alone mid-run, then an access in the first cycle after
    @(negedge clk);
    presetn = 0;
    @(negedge clk);
    if (pready !== 0 || port_control[0].enable !== 0 || port_control[0].disable_link !== 0) begin
      $error("presetn effect");
      errors++;
    end
    @(posedge clk);
    #0.1 presetn = 1;
    check_resets();
    check_read(16'h234, 32'h0000_00E4);

    // access phase already running when presetn is released gets one wait state
    @(negedge clk);
    presetn = 0;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = 16'h000;
    pstrb = 0;
    @(negedge clk);
    penable = 1;
    presetn = 1;
    @(negedge clk);
    if (pready !== 1 || prdata !== 32'h494B_0100 || pslverr !== 0) begin
      $error("first access after reset: %b %h", pready, prdata);
      errors++;
    end
    @(negedge clk);
    psel = 0;
    penable = 0;

    // back-to-back transfers with random strobes against a shadow
    begin
      automatic logic [31:0] shadow = 32'd8000;
      for (int i = 0; i < 200; i++) begin
        automatic logic [31:0] data = $urandom;
        automatic logic [ 3:0] strb = 4'($urandom);
        automatic logic [31:0] m = shadow;
        for (int b = 0; b < 2; b++) if (strb[b]) m[8*b+:8] = data[8*b+:8];
        write(16'h11C, data, strb);
        shadow = {16'd0, m[15:0]};
        check_read(16'h11C, shadow);
      end
    end

    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $error("%s failed", "ikr_registers_tb");
    $finish;
  end
endmodule
