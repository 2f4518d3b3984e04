// Register file test: reset values, strobes, holes, pulses, clamps, status view, mode, presetn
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
  ikr_port_control_t [3:0] port_control;
  ikr_port_status_t [3:0] port_status;
  ikr_host_control_t host_control;
  ikr_mode_command_t [1:0] mode_command;
  ikr_port_mode_e [1:0] port_mode;
  logic [1:0] mode_refused;
  int errors = 0;
  int checks = 0;

  always #1 clk = ~clk;

  ikr_apb_registers dut (.*);

  // link blocks in address order: port 0 link A, port 1 link A, port 0 link B, port 1 link B
  localparam logic [15:0] BlockBase[4] = '{16'h100, 16'h200, 16'h300, 16'h400};
  localparam int BlockTarget[4] = '{0, 2, 1, 3};

  // pulse monitors, per link target 2 * port + link
  int release_pulses[4], log_clear_pulses[4], retrain_pulses[4], counts_clear_pulses[4];
  logic [16:0] clear_seen[4];
  always @(posedge clk)
    for (int t = 0; t < 4; t++) begin
      if (!presetn) continue;
      if (port_control[t].release_port) release_pulses[t]++;
      if (port_control[t].header_log_clear) log_clear_pulses[t]++;
      if (port_control[t].retrain) retrain_pulses[t]++;
      if (port_control[t].lane_counts_clear) counts_clear_pulses[t]++;
      if (port_control[t].error_clear != 0) clear_seen[t] = port_control[t].error_clear;
    end

  // Clock edges seen with presetn low, and the time of the last rising edge
  localparam realtime Period = 2ns;
  int unsigned low_edges = 0;
  realtime edge_time = 0;
  realtime released_at = -100ns;
  always @(posedge clk) begin
    edge_time = $realtime;
    low_edges = presetn ? 0 : low_edges + 1;
  end
  always @(posedge presetn) released_at = $realtime;

  // Every field that leaves the register file changes in the time step of a rising clk edge
  always @(port_control or host_control or mode_command)
    if ($realtime != edge_time) begin
      $error("register file output changed between clock edges");
      errors++;
    end

  // mode commands: count, last mode, and never two cycles running. A write under way when
  // presetn falls may still issue its command at one of the next two edges, never later.
  int command_pulses[2];
  ikr_port_mode_e command_mode[2];
  logic [1:0] command_last = 0;
  always @(posedge clk)
    for (int p = 0; p < 2; p++) begin
      if (mode_command[p].valid === 1) begin
        command_pulses[p]++;
        command_mode[p] = mode_command[p].mode;
        if (command_last[p] || low_edges > 3) begin
          $error("mode command %0d longer than a cycle or in presetn", p);
          errors++;
        end
      end
      command_last[p] = mode_command[p].valid === 1;
    end

  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    int waits = 0;
    int allowed;
    @(negedge clk);
    // Wait states only for an access that meets the release of presetn
    allowed = ($realtime - released_at < 3 * Period) ? 3 : 0;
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
    if (waits > allowed) begin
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
      '{16'h004, 32'h0080_0702},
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
      '{16'h038, 3200},
      '{16'h040, 32'hFFFF_FFFF},
      '{16'h044, 32'hFFFF_FFFF},
      '{16'h048, 0},
      '{16'h04C, 0},
      '{16'h050, 32'hFFFF_FFFF},
      '{16'h054, 32'hFFFF_FFFF},
      '{16'h058, 0},
      '{16'h05C, 0},
      '{16'h060, 32'hE000_0000},
      '{16'h064, 32'hFFFF_FFFF}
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

  // PORT_MODE after reset with the port unbifurcated: PRESENT in link A blocks only
  task automatic check_resets();
    foreach (global_reset[i]) check_read(global_reset[i].offset, global_reset[i].value);
    for (int b = 0; b < 4; b++) begin
      foreach (port_reset[i]) check_read(BlockBase[b] + port_reset[i].offset, port_reset[i].value);
      check_read(BlockBase[b] + 16'h0F0, (b < 2) ? 32'h2 : 32'h0);
    end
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
    port_mode = {ModeX8, ModeX8};
    mode_refused = 0;
    presetn = 0;
    repeat (3) @(posedge clk);
    #0.1 presetn = 1;

    // reset values, port control outputs
    check_resets();
    for (int t = 0; t < 4; t++) begin
      if (port_control[t].enable !== 0 || port_control[t].max_payload !== 2
          || port_control[t].max_width !== WidthX8 || port_control[t].error_mask !== 17'h0_F800
          || port_control[t].dma_base !== '1 || port_control[t].dma_limit !== '0
          || host_control.mmio_base[t] !== '1 || host_control.mmio_limit[t] !== '0) begin
        $error("control outputs of target %0d at reset", t);
        errors++;
      end
    end
    if (host_control.admission_timeout !== 3200 || host_control.config_base !== '0
        || host_control.config_b_base !== 64'hFFFF_FFFF_E000_0000 || mode_command !== '0) begin
      $error("host control or mode command at reset");
      errors++;
    end

    // status registers of the lane block follow the port status
    for (int b = 0; b < 4; b++) begin
      check_read(BlockBase[b] + 16'h0C0, 0);
      check_read(BlockBase[b] + 16'h0DC, 0);
      for (int i = 0; i < 4; i++) check_read(BlockBase[b] + 16'h0E0 + 16'(4 * i), 0);
    end

    // holes and out of map
    check_read(16'h008, 0, 1);
    check_read(16'h03C, 0, 1);
    check_read(16'h068, 0, 1);
    check_read(16'h0FC, 0, 1);
    check_read(16'h16C, 0);
    check_read(16'h26C, 0);
    for (int b = 0; b < 4; b++) begin
      check_read(BlockBase[b] + 16'h0F4, 0, 1);
      check_read(BlockBase[b] + 16'h0F8, 0, 1);
      check_read(BlockBase[b] + 16'h0FC, 0, 1);
      write(BlockBase[b] + 16'h0F4, 32'h1234, 4'hF, 1);
      write(BlockBase[b] + 16'h0FC, 32'h1234, 4'hF, 1);
    end
    check_read(16'h500, 0, 1);
    check_read(16'h5F0, 0, 1);
    check_read(16'h600, 0, 1);
    check_read(16'hFFFC, 0, 1);
    write(16'h068, 32'h1234, 4'hF, 1);
    write(16'h500, 32'h1234, 4'hF, 1);
    write(16'h534, 32'h1234, 4'hF, 1);
    write(16'hFF00, 32'h1234, 4'hF, 1);
    for (int t = 0; t < 4; t++) begin
      if (port_control[t].enable !== 0 || port_control[t].requester_id !== 0) begin
        $error("hole write reached target %0d", t);
        errors++;
      end
    end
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
    check_read(16'h310, 10);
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
    if (host_control.mmio_limit[2] !== 64'h20) begin
      $error("mmio1 limit");
      errors++;
    end

    // link B MMIO windows: target 2 * port + 1
    write(16'h040, 32'h4000_0000);
    write(16'h044, 32'h0000_0012);
    write(16'h048, 32'h7FFF_FFFF);
    write(16'h04C, 32'h0000_0012);
    write(16'h05C, 32'h0000_0034, 4'b0001);
    write(16'h050, 32'h0000_1000, 4'b0010);
    check_read(16'h040, 32'h4000_0000);
    check_read(16'h044, 32'h0000_0012);
    check_read(16'h048, 32'h7FFF_FFFF);
    check_read(16'h050, 32'hFFFF_10FF);
    check_read(16'h05C, 32'h0000_0034);
    check_read(16'h010, 32'hFFFF_FFFF);
    check_read(16'h018, 32'h0000_FFFF);
    if (host_control.mmio_base[1] !== 64'h12_4000_0000
        || host_control.mmio_limit[1] !== 64'h12_7FFF_FFFF
        || host_control.mmio_base[3] !== 64'hFFFF_FFFF_FFFF_10FF
        || host_control.mmio_limit[3] !== 64'h34_0000_0000
        || host_control.mmio_base[0] !== '1 || host_control.mmio_base[2] !== '1
        || host_control.mmio_limit[2] !== 64'h20) begin
      $error("link B mmio windows");
      errors++;
    end

    // CONFIG_B_BASE: bits 63:29 and ENABLE in bit 0, independent of CONFIG_BASE
    write(16'h060, 32'hFFFF_FFFF);
    check_read(16'h060, 32'hE000_0001);
    write(16'h064, 32'h0000_0001);
    write(16'h060, 32'h4000_0000, 4'b1000);
    check_read(16'h060, 32'h4000_0001);
    write(16'h060, 32'h0000_0000, 4'b0001);
    check_read(16'h060, 32'h4000_0000);
    check_read(16'h064, 32'h0000_0001);
    check_read(16'h030, 32'h0);
    if (host_control.config_b_base !== 64'h1_4000_0000 || host_control.config_base !== '0) begin
      $error("config b base %h", host_control.config_b_base);
      errors++;
    end
    write(16'h060, 32'h2000_0001);
    if (host_control.config_b_base !== 64'h1_2000_0001) begin
      $error("config b enable %h", host_control.config_b_base);
      errors++;
    end
    write(16'h030, 32'hFFFF_FFFF);
    check_read(16'h030, 32'hE000_0000);
    check_read(16'h060, 32'h2000_0001);
    write(16'h038, 32'hFFFF_0400);
    check_read(16'h038, 32'h0000_0400);
    write(16'h208, 32'hFF5A_0123);
    check_read(16'h208, 32'h005A_0123);
    if (port_control[2].link_number !== 8'h5A || port_control[2].requester_id !== 16'h0123) begin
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
    if (port_control[2].nak_timeout !== 16'd0 || port_control[2].nak_repeat !== 8'd32) begin
      $error("NAK timeout %0d repeat %0d", port_control[2].nak_timeout, port_control[2].nak_repeat);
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
    if (port_control[0].error_severity !== 34'h2_003B_FEA7 || port_control[2].error_severity !== 34'h0_003B_FEA7)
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
        || port_control[0].stable_blocks !== 8'h20 || port_control[2].max_width !== WidthX8) begin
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
    if (port_control[2].lane_error_limit !== 16'd0 || port_control[2].lane_error_window_us !== 16'd1)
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
    if (port_control[2].run_recovery_limit !== 4'd2 || port_control[2].run_recovery_window_us !== 16'd3
        || port_control[2].repair_time_us !== 16'd1) begin
      $error("lane recovery fields");
      errors++;
    end

    // LANE_COMMAND pulses, reads as zero
    write(16'h1CC, 32'h1);
    write(16'h2CC, 32'h2);
    write(16'h2CC, 32'h3, 4'b0000);
    write(16'h1CC, 32'h3);
    repeat (2) @(posedge clk);
    if (retrain_pulses[0] != 2 || retrain_pulses[2] != 0 || counts_clear_pulses[0] != 1
        || counts_clear_pulses[2] != 1 || retrain_pulses[1] != 0 || retrain_pulses[3] != 0) begin
      $error("lane command pulses %0d %0d %0d %0d", retrain_pulses[0], retrain_pulses[2],
             counts_clear_pulses[0], counts_clear_pulses[2]);
      errors++;
    end
    check_read(16'h1CC, 0);

    // pulses
    write(16'h104, 32'h1);
    write(16'h204, 32'h2);
    write(16'h204, 32'h3, 4'b0000);
    repeat (2) @(posedge clk);
    if (release_pulses[0] != 1 || release_pulses[2] != 0 || log_clear_pulses[2] != 1
        || log_clear_pulses[0] != 0 || release_pulses[1] != 0 || log_clear_pulses[3] != 0) begin
      $error("pulses %0d %0d %0d %0d", release_pulses[0], release_pulses[2], log_clear_pulses[0],
             log_clear_pulses[2]);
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
    port_status[2].link_state = LinkRecovery;
    port_status[2].link_up = 0;
    port_status[2].contained = 1;
    port_status[2].quiesced = 1;
    port_status[2].header_log_valid = 1;
    port_status[2].error_status = 17'h1_8421;
    port_status[2].header_log = 128'h0011_2233_4455_6677_8899_AABB_CCDD_EEFF;
    for (int i = 0; i < 17; i++) port_status[2].error_counters[i] = 16'(16'h1000 + i * 3);
    port_status[2].width = WidthX4;
    port_status[2].group = 2'd1;
    port_status[2].old_width = WidthX8;
    port_status[2].lane_test = 1;
    port_status[2].long_test = 0;
    port_status[2].receive_mask = 8'hF0;
    port_status[2].partner_mask = 8'h7E;
    port_status[2].bad_lanes = 8'h81;
    for (int i = 0; i < 8; i++) port_status[2].lane_corrected[i] = 16'(16'hC000 + i);
    port_status[2].posted_dropped = 32'hDEAD_BEEF;
    port_status[2].partner_posted = '{header: 8'h40, data: 12'h7C0};
    port_status[2].partner_non_posted = '{header: 8'h20, data: 12'h001};
    port_status[2].partner_completion = '{header: 8'h00, data: 12'h000};
    port_status[2].replay_acked = 8'h11;
    port_status[2].replay_next = 8'h22;
    port_status[2].receive_expected = 8'h33;
    port_status[2].round_trip = 16'hA5C3;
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

    // link B status view: port 0 link B is target 1, port 1 link B is target 3
    port_status[1].link_state = LinkL0;
    port_status[1].link_up = 1;
    port_status[1].error_status = 17'h0_0003;
    port_status[1].posted_dropped = 32'h0000_0042;
    port_status[1].round_trip = 16'h0190;
    port_status[1].width = WidthX4;
    port_status[1].receive_mask = 8'h0F;
    port_status[1].partner_mask = 8'h0F;
    port_status[1].error_counters[16] = 16'h0007;
    check_read(16'h334, 32'h0000_0013);
    check_read(16'h330, 32'h0000_0003);
    check_read(16'h338, 32'h0000_0042);
    check_read(16'h36C, 32'h0000_0190);
    check_read(16'h3DC, 32'h000F_0F02);
    check_read(16'h3C0, 32'h0000_0007);
    check_read(16'h434, 32'h0);
    port_status[3].link_state = LinkDisabled;
    port_status[3].contained  = 1;
    check_read(16'h434, 32'h0000_0025);
    check_read(16'h234, 32'h0000_00E4);
    check_read(16'h134, 32'h0);
    write(16'h334, 32'hFFFF_FFFF);
    check_read(16'h334, 32'h0000_0013);

    // link B control fields are their own; link A writes above left them at reset
    check_read(16'h344, 32'hFFFF_FFFF);
    check_read(16'h408, 32'h0);
    check_read(16'h4D0, 1000);
    check_read(16'h4D4, (100 << 16) | 1000);
    check_read(16'h4D8, (10000 << 16) | 4);
    check_read(16'h30C, 50000);
    write(16'h300, 32'h0000_0107);
    check_read(16'h300, 32'h0000_0107);
    check_read(16'h100, 32'h0000_0015);
    if (!port_control[1].enable || !port_control[1].soft_reset || !port_control[1].disable_link
        || port_control[1].max_payload !== 0 || port_control[1].max_read_request !== 1
        || port_control[0].soft_reset || port_control[0].max_payload !== 1
        || port_control[3].enable || port_control[2].enable) begin
      $error("link B control");
      errors++;
    end
    write(16'h408, 32'h0077_BEEF);
    check_read(16'h408, 32'h0077_BEEF);
    check_read(16'h208, 32'h005A_0123);
    if (port_control[3].requester_id !== 16'hBEEF || port_control[3].link_number !== 8'h77
        || port_control[2].requester_id !== 16'h0123) begin
      $error("link B identity");
      errors++;
    end
    write(16'h4C8, 32'h0000_0802);
    check_read(16'h4C8, 32'h0000_0802);
    check_read(16'h2C8, 32'h0000_1013);
    check_read(16'h3C8, 32'h0000_1013);
    if (port_control[3].max_width !== WidthX4 || port_control[3].repair_enable !== 0
        || port_control[3].stable_blocks !== 8'd8 || port_control[2].max_width !== WidthX8
        || port_control[1].max_width !== WidthX8) begin
      $error("link B lane control");
      errors++;
    end
    write(16'h30C, 32'd10);
    check_read(16'h30C, 50);
    check_read(16'h10C, 1234);
    write(16'h340, 32'h0000_2000);
    if (port_control[1].dma_base !== 64'hFFFF_FFFF_0000_2000
        || port_control[0].dma_base !== 64'h8765_4321_0000_1000) begin
      $error("link B dma base %h", port_control[1].dma_base);
      errors++;
    end

    // link B pulses
    write(16'h304, 32'h3);
    write(16'h4CC, 32'h1);
    write(16'h330, 32'hFFFF_FFFF, 4'b0001);
    repeat (2) @(posedge clk);
    if (release_pulses[1] != 1 || log_clear_pulses[1] != 1 || release_pulses[0] != 1
        || retrain_pulses[3] != 1 || retrain_pulses[2] != 0 || clear_seen[1] !== 17'h0_00FF
        || clear_seen[0] !== 17'h1_0000 || release_pulses[3] != 0) begin
      $error("link B pulses");
      errors++;
    end

    // PORT_MODE reads the effective mode, and PRESENT of link B follows it
    port_mode[1] = ModeBifurcated;
    check_read(16'h1F0, 32'h0000_0002);
    check_read(16'h3F0, 32'h0000_0000);
    check_read(16'h2F0, 32'h0000_0003);
    check_read(16'h4F0, 32'h0000_0003);

    // a command is one pulse in the cycle after the access phase, with the mode of bit 0
    write(16'h1F0, 32'h0000_0011);
    if (mode_command[0].valid !== 1 || mode_command[0].mode !== ModeBifurcated
        || mode_command[1].valid !== 0) begin
      $error("mode command after write");
      errors++;
    end
    @(posedge clk);
    #0.1;
    if (mode_command[0].valid !== 0) begin
      $error("mode command longer than a cycle");
      errors++;
    end
    check_read(16'h1F0, 32'h0000_0002);
    if (command_pulses[0] != 1 || command_pulses[1] != 0
        || command_mode[0] !== ModeBifurcated) begin
      $error("mode command count %0d %0d", command_pulses[0], command_pulses[1]);
      errors++;
    end

    // writes that issue no command
    write(16'h1F0, 32'h0000_0001);
    write(16'h1F0, 32'h0000_0011, 4'b1110);
    write(16'h3F0, 32'h0000_0011);
    write(16'h4F0, 32'h0000_0111);
    write(16'h1EC, 32'h0000_0011);
    write(16'h1F4, 32'h0000_0011, 4'hF, 1);
    write(16'h0F0, 32'h0000_0011, 4'hF, 1);
    write(16'h5F0, 32'h0000_0011, 4'hF, 1);
    repeat (2) @(posedge clk);
    if (command_pulses[0] != 1 || command_pulses[1] != 0) begin
      $error("mode command from a write without one %0d %0d", command_pulses[0], command_pulses[1]);
      errors++;
    end
    write(16'h2F0, 32'h0000_0010);
    if (mode_command[1].valid !== 1 || mode_command[1].mode !== ModeX8
        || mode_command[0].valid !== 0) begin
      $error("port 1 mode command");
      errors++;
    end
    repeat (2) @(posedge clk);
    if (command_pulses[0] != 1 || command_pulses[1] != 1 || command_mode[1] !== ModeX8) begin
      $error("port 1 mode command count");
      errors++;
    end

    // REFUSED: sticky, read in both blocks, cleared by a link A write of bit 8 alone
    @(negedge clk);
    mode_refused[0] = 1;
    @(negedge clk);
    mode_refused[0] = 0;
    check_read(16'h1F0, 32'h0000_0102);
    check_read(16'h3F0, 32'h0000_0100);
    check_read(16'h2F0, 32'h0000_0003);
    check_read(16'h4F0, 32'h0000_0003);
    write(16'h3F0, 32'h0000_0100);
    check_read(16'h1F0, 32'h0000_0102);
    write(16'h1F0, 32'h0000_0100, 4'b0001);
    check_read(16'h1F0, 32'h0000_0102);
    write(16'h1F0, 32'hFFFF_FEEF);
    check_read(16'h1F0, 32'h0000_0102);
    write(16'h1F0, 32'h0000_0100, 4'b0010);
    check_read(16'h1F0, 32'h0000_0002);
    check_read(16'h3F0, 32'h0000_0000);
    if (command_pulses[0] != 1) begin
      $error("mode command from a REFUSED write");
      errors++;
    end

    // a command with the clear, then its refusal
    @(negedge clk);
    mode_refused[0] = 1;
    @(negedge clk);
    mode_refused[0] = 0;
    write(16'h1F0, 32'h0000_0110);
    check_read(16'h1F0, 32'h0000_0002);
    @(negedge clk);
    mode_refused[0] = 1;
    @(negedge clk);
    mode_refused[0] = 0;
    check_read(16'h1F0, 32'h0000_0102);
    if (command_pulses[0] != 2 || command_mode[0] !== ModeX8) begin
      $error("mode command with clear");
      errors++;
    end

    // a refusal in the cycle of a clear is kept
    write(16'h1F0, 32'h0000_0100);
    fork
      write(16'h1F0, 32'h0000_0100, 4'b0010);
      begin
        wait (psel && penable);
        mode_refused[0] = 1;
        @(negedge clk);
        mode_refused[0] = 0;
      end
    join
    check_read(16'h1F0, 32'h0000_0102);

    // refusals are per port
    @(negedge clk);
    mode_refused[1] = 1;
    @(negedge clk);
    mode_refused[1] = 0;
    check_read(16'h2F0, 32'h0000_0103);
    check_read(16'h4F0, 32'h0000_0103);
    check_read(16'h1F0, 32'h0000_0102);
    port_mode[1] = ModeX8;
    check_read(16'h2F0, 32'h0000_0102);
    check_read(16'h4F0, 32'h0000_0100);

    // presetn alone mid-run, then an access in the first cycle after. The fields keep their
    // values for two edges and take their reset values at the third.
    @(negedge clk);
    begin
      automatic ikr_port_control_t [3:0] control_before = port_control;
      automatic ikr_host_control_t host_before = host_control;
      presetn = 0;
      repeat (2) begin
        @(negedge clk);
        if (pready !== 0 || port_control !== control_before || host_control !== host_before) begin
          $error("presetn effect before the third edge");
          errors++;
        end
      end
      @(negedge clk);
      if (port_control[0].enable !== 0 || port_control[0].disable_link !== 0
          || host_control.mmio_base[0] !== '1) begin
        $error("presetn effect");
        errors++;
      end
    end
    @(posedge clk);
    #0.1 presetn = 1;
    check_resets();
    check_read(16'h234, 32'h0000_00E4);
    check_read(16'h334, 32'h0000_0013);
    if (command_pulses[0] != 2 || command_pulses[1] != 1) begin
      $error("mode command from presetn");
      errors++;
    end

    // An access phase already running when presetn is released waits for the fields to leave
    // reset, and pready rises at the third edge after the release
    @(negedge clk);
    presetn = 0;
    psel = 1;
    penable = 0;
    pwrite = 0;
    paddr = 16'h000;
    pstrb = 0;
    @(negedge clk);
    @(negedge clk);
    penable = 1;
    presetn = 1;
    repeat (2) begin
      @(negedge clk);
      if (pready !== 0) begin
        $error("pready before the fields left reset");
        errors++;
      end
    end
    @(negedge clk);
    if (pready !== 1 || prdata !== 32'h494B_0100 || pslverr !== 0) begin
      $error("first access after reset: %b %h", pready, prdata);
      errors++;
    end
    @(negedge clk);
    psel = 0;
    penable = 0;

    // presetn with both ports bifurcated: MODE still follows the steering, REFUSED clears
    port_mode = {ModeBifurcated, ModeBifurcated};
    @(negedge clk);
    mode_refused = 2'b11;
    @(negedge clk);
    mode_refused = 2'b00;
    check_read(16'h1F0, 32'h0000_0103);
    @(negedge clk);
    presetn = 0;
    @(negedge clk);
    @(posedge clk);
    #0.1 presetn = 1;
    for (int b = 0; b < 4; b++) check_read(BlockBase[b] + 16'h0F0, 32'h0000_0003);

    // presetn in the cycle of a command pulse leaves the pulse whole, and nothing follows
    write(16'h2F0, 32'h0000_0010);
    if (mode_command[1].valid !== 1) begin
      $error("no mode command before presetn");
      errors++;
    end
    presetn = 0;
    #0.1;
    if (mode_command[1].valid !== 1 || mode_command[1].mode !== ModeX8) begin
      $error("mode command cut by presetn");
      errors++;
    end
    @(negedge clk);
    @(posedge clk);
    #0.1 presetn = 1;
    repeat (4) @(posedge clk);
    #0.1;
    if (command_pulses[0] != 2 || command_pulses[1] != 2 || mode_command !== '0) begin
      $error("mode command after presetn %0d %0d", command_pulses[0], command_pulses[1]);
      errors++;
    end
    port_mode = {ModeX8, ModeX8};
    check_read(16'h1F0, 32'h0000_0002);
    check_read(16'h3F0, 32'h0000_0000);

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
