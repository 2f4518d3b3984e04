// APB4 register file: global block at 0x000 and one block of 0x100 bytes per link, the link A
// blocks from 0x100 and the link B blocks after them. The setup phase registers the read data and
// the decode, so every transfer completes in its access phase with no wait state. Writes take
// effect in the access phase, byte by byte. PORT_MODE turns a write into a one-cycle mode command
// for the port's lane steering, which holds the effective mode and reports a refusal back.
module ikr_apb_registers
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic presetn,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ApbAddrWidth-1:0] paddr,
    input logic [ApbDataWidth-1:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [ApbDataWidth-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output ikr_port_control_t [LinkTargetCount-1:0] port_control,
    input ikr_port_status_t [LinkTargetCount-1:0] port_status,
    output ikr_host_control_t host_control,
    output ikr_mode_command_t [PortCount-1:0] mode_command,
    input ikr_port_mode_e [PortCount-1:0] port_mode,
    input logic [PortCount-1:0] mode_refused
);

  localparam int unsigned OffsetWidth = 6;
  localparam int unsigned BlockWidth = ApbAddrWidth - OffsetWidth - 2;
  localparam int unsigned TargetIndexWidth = $clog2(LinkTargetCount);

  // Global block word offsets
  localparam int unsigned RegId = 'h00;
  localparam int unsigned RegBuild = 'h01;
  localparam int unsigned RegMmio = 'h04;  // four words per port, link A windows
  localparam int unsigned MmioWords = 4;
  localparam int unsigned RegConfigBaseLow = RegMmio + MmioWords * PortCount;
  localparam int unsigned RegConfigBaseHigh = RegConfigBaseLow + 1;
  localparam int unsigned RegAdmission = RegConfigBaseHigh + 1;
  localparam int unsigned RegMmioB = 'h10;  // link B windows
  localparam int unsigned RegConfigBBaseLow = RegMmioB + MmioWords * PortCount;
  localparam int unsigned RegConfigBBaseHigh = RegConfigBBaseLow + 1;

  // Link block word offset, above the last register of ikr_reg_port
  localparam int unsigned RegPortMode = 'h3C;

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h494B_0100;
  localparam int unsigned ConfigWindowBits = 29;  // 512 MB
  localparam int unsigned ConfigEnableBit = 0;
  localparam logic [ApbDataWidth-1:0] ConfigBBaseLowBits =
      ~((ApbDataWidth'(1) << ConfigWindowBits) - 1) | (ApbDataWidth'(1) << ConfigEnableBit);

  // The second configuration window has a base only, so no base value can leave it empty. It
  // carries an enable in bit 0 of its base instead, which the slave decode checks, and its base
  // resets to the top of the address space.
  localparam ikr_host_control_t HostReset = '{
      mmio_base: '1,
      mmio_limit: '0,
      config_base: '0,
      config_b_base: {{(AddrWidth - ConfigWindowBits) {1'b1}}, ConfigWindowBits'(0)},
      admission_timeout: 16'd3200
  };

  // Link A blocks from 0x100, then the link B blocks
  function automatic int unsigned target_block(input int unsigned target);
    int unsigned port = target / LinkCount;
    return (target % LinkCount == LinkA) ? port + 1 : PortCount + port + 1;
  endfunction

  function automatic int unsigned mmio_window(input int unsigned target);
    return ((target % LinkCount == LinkA) ? RegMmio : RegMmioB) / MmioWords + target / LinkCount;
  endfunction

  // ---------------------------------------------------------------------------
  // Field reset
  // ---------------------------------------------------------------------------
  // Every field is cleared synchronously from presetn seen at two clock edges. Cleared directly
  // by presetn, a field would change between edges, and consumers on rst_n that load it along
  // paths of different length could take it split.
  logic fields_rst_n;

  ikr_reset_sync_edge u_fields_reset (
      .clk      (clk),
      .rst_n    (presetn),
      .rst_n_out(fields_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  logic [BlockWidth-1:0] block;
  logic [OffsetWidth-1:0] offset;
  logic sample;
  logic write_valid;
  logic access_q;
  logic pready_q;
  logic pslverr_q;
  logic [ApbDataWidth-1:0] prdata_q;

  assign block = paddr[ApbAddrWidth-1-:BlockWidth];
  assign offset = paddr[OffsetWidth+1:2];

  // No access completes while the fields are in reset, so an access that meets the release of
  // presetn takes wait states until the synchronizer lets the fields go
  assign sample = psel && !access_q && fields_rst_n;
  assign write_valid = psel && penable && pwrite && access_q;

  // The access phase tracking feeds the fields' write enables, so it is cleared synchronously
  // with them. pready_q is its copy on presetn for the requester.
  always_ff @(posedge clk) begin
    if (!fields_rst_n) begin
      access_q <= 1'b0;
    end else begin
      access_q <= sample;
    end
  end

  // ---------------------------------------------------------------------------
  // Link blocks
  // ---------------------------------------------------------------------------
  logic [LinkTargetCount-1:0][ApbDataWidth-1:0] port_read_data;
  logic [LinkTargetCount-1:0] port_read_hit;

  for (genvar target = 0; target < LinkTargetCount; target++) begin : g_port
    ikr_reg_port #(
        .OffsetWidth(OffsetWidth)
    ) u_reg_port (
        .clk         (clk),
        .sync_rst_n  (fields_rst_n),
        .offset      (offset),
        .write_valid (write_valid && (int'(block) == target_block(target))),
        .write_data  (pwdata),
        .write_strobe(pstrb),
        .read_data   (port_read_data[target]),
        .read_hit    (port_read_hit[target]),
        .control     (port_control[target]),
        .status      (port_status[target])
    );
  end

  // ---------------------------------------------------------------------------
  // Port mode
  // ---------------------------------------------------------------------------
  ikr_mode_command_t [PortCount-1:0] command_q;
  logic [PortCount-1:0] refused_q;
  logic [PortCount-1:0] mode_write;
  logic [PortCount-1:0] command_write;
  logic [PortCount-1:0] refused_clear;
  logic [LinkTargetCount-1:0][ApbDataWidth-1:0] mode_view;

  // Only the link A block takes writes
  for (genvar port = 0; port < PortCount; port++) begin : g_mode
    assign mode_write[port] = write_valid && (int'(block) == target_block(
        LinkCount * port + LinkA
    )) && (int'(offset) == RegPortMode);
    assign command_write[port] = mode_write[port] && pstrb[0] && pwdata[4];
    assign refused_clear[port] = mode_write[port] && pstrb[1] && pwdata[8];

    for (genvar link = 0; link < LinkCount; link++) begin : g_view
      always_comb begin
        mode_view[LinkCount*port+link] = '0;
        mode_view[LinkCount*port+link][0] = port_mode[port];
        mode_view[LinkCount*port+link][1] = (link == LinkA) || (port_mode[port] == ModeBifurcated);
        mode_view[LinkCount*port+link][8] = refused_q[port];
      end
    end
  end

  // A refusal in the cycle of a clear wins, because it belongs to a later command
  always_ff @(posedge clk) begin
    if (!fields_rst_n) begin
      command_q <= '0;
      refused_q <= '0;
    end else begin
      for (int port = 0; port < PortCount; port++) begin
        command_q[port].valid <= command_write[port];
        if (command_write[port]) begin
          command_q[port].mode <= ikr_port_mode_e'(pwdata[0]);
        end
        if (mode_refused[port]) begin
          refused_q[port] <= 1'b1;
        end else if (refused_clear[port]) begin
          refused_q[port] <= 1'b0;
        end
      end
    end
  end

  assign mode_command = command_q;

  // ---------------------------------------------------------------------------
  // Global block
  // ---------------------------------------------------------------------------
  ikr_host_control_t host_q;
  logic [ApbDataWidth-1:0] build_value;
  logic [ApbDataWidth-1:0] global_value;
  logic global_hit;
  logic [ApbDataWidth-1:0] global_merged;
  logic mmio_hit;
  logic [TargetIndexWidth-1:0] mmio_target;

  assign build_value = {
    16'(Cfg.replay_depth),
    5'd0,
    1'(LinkCount > 1),
    Cfg.selective_replay,
    Cfg.fec_enable,
    4'd0,
    4'(PortCount)
  };

  // Four words per link target, base low, base high, limit low, limit high
  always_comb begin
    mmio_hit = 1'b0;
    mmio_target = '0;
    for (int target = 0; target < LinkTargetCount; target++) begin
      if (int'(offset[OffsetWidth-1:2]) == mmio_window(target)) begin
        mmio_hit = 1'b1;
        mmio_target = TargetIndexWidth'(target);
      end
    end
  end

  always_comb begin
    global_value = '0;
    global_hit   = 1'b1;
    if (int'(offset) == RegId) begin
      global_value = IdValue;
    end else if (int'(offset) == RegBuild) begin
      global_value = build_value;
    end else if (mmio_hit) begin
      unique case (offset[1:0])
        2'd0: global_value = host_q.mmio_base[mmio_target][31:0];
        2'd1: global_value = host_q.mmio_base[mmio_target][63:32];
        2'd2: global_value = host_q.mmio_limit[mmio_target][31:0];
        default: global_value = host_q.mmio_limit[mmio_target][63:32];
      endcase
    end else if (int'(offset) == RegConfigBaseLow) begin
      global_value = host_q.config_base[31:0];
    end else if (int'(offset) == RegConfigBaseHigh) begin
      global_value = host_q.config_base[63:32];
    end else if (int'(offset) == RegAdmission) begin
      global_value[15:0] = host_q.admission_timeout;
    end else if (int'(offset) == RegConfigBBaseLow) begin
      global_value = host_q.config_b_base[31:0];
    end else if (int'(offset) == RegConfigBBaseHigh) begin
      global_value = host_q.config_b_base[63:32];
    end else begin
      global_hit = 1'b0;
    end
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    assign global_merged[8*lane+:8] = pstrb[lane] ? pwdata[8*lane+:8] : global_value[8*lane+:8];
  end

  always_ff @(posedge clk) begin
    if (!fields_rst_n) begin
      host_q <= HostReset;
    end else if (write_valid && block == '0) begin
      if (mmio_hit) begin
        unique case (offset[1:0])
          2'd0: host_q.mmio_base[mmio_target][31:0] <= global_merged;
          2'd1: host_q.mmio_base[mmio_target][63:32] <= global_merged;
          2'd2: host_q.mmio_limit[mmio_target][31:0] <= global_merged;
          default: host_q.mmio_limit[mmio_target][63:32] <= global_merged;
        endcase
      end else if (int'(offset) == RegConfigBaseLow) begin
        host_q.config_base[31:0] <= {global_merged[31:ConfigWindowBits], ConfigWindowBits'(0)};
      end else if (int'(offset) == RegConfigBaseHigh) begin
        host_q.config_base[63:32] <= global_merged;
      end else if (int'(offset) == RegAdmission) begin
        host_q.admission_timeout <= global_merged[15:0];
      end else if (int'(offset) == RegConfigBBaseLow) begin
        // We mask the word instead of joining the base bits, a zero field and ENABLE. Verilator
        // 5.052 drops the base bits of that concatenation when it lands across a 32-bit word of
        // host_q, so its runs read 0x0000_0001 after a write of all ones.
        host_q.config_b_base[31:0] <= global_merged & ConfigBBaseLowBits;
      end else if (int'(offset) == RegConfigBBaseHigh) begin
        host_q.config_b_base[63:32] <= global_merged;
      end
    end
  end

  assign host_control = host_q;

  // ---------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------
  logic [ApbDataWidth-1:0] read_value;
  logic read_hit;

  always_comb begin
    read_value = '0;
    read_hit   = 1'b0;
    if (block == '0) begin
      read_value = global_value;
      read_hit   = global_hit;
    end
    for (int target = 0; target < LinkTargetCount; target++) begin
      if (int'(block) == target_block(target)) begin
        if (int'(offset) == RegPortMode) begin
          read_value = mode_view[target];
          read_hit   = 1'b1;
        end else begin
          read_value = port_read_data[target];
          read_hit   = port_read_hit[target];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= sample;
      if (sample) begin
        pslverr_q <= !read_hit;
        prdata_q  <= (pwrite || !read_hit) ? '0 : read_value;
      end
    end
  end

  assign pready  = pready_q;
  assign pslverr = pready_q && pslverr_q;
  assign prdata  = prdata_q;

  // Every access is allowed and registers are whole words, so pprot and paddr[1:0] are ignored
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};

`ifndef SYNTHESIS
  logic apb_in_reset;
  assign apb_in_reset = presetn !== 1'b1 || fields_rst_n !== 1'b1;

  // Requester side of APB4
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (apb_in_reset) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (apb_in_reset) (psel && !penable) |=> (psel && penable));
  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (apb_in_reset) (psel && penable && !pready) |=> ($stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )));
  a_stable_setup_to_access :
  assert property (@(posedge clk) disable iff (apb_in_reset) (psel && !penable) |=> ($stable(
      paddr
  ) && $stable(
      pwrite
  )));

  // Completer side
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (apb_in_reset) pready |-> (psel && penable));
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (apb_in_reset) pslverr |-> pready);
  a_one_cycle_ready :
  assert property (@(posedge clk) disable iff (apb_in_reset) pready |=> !pready);
  a_no_wait_after_setup :
  assert property (@(posedge clk) disable iff (apb_in_reset)
      (psel && !penable && !pready && fields_rst_n) |=> pready);

  // Field reset: no access completes and every field holds its reset value
  a_no_ready_in_field_reset :
  assert property (@(posedge clk) !fields_rst_n |=> !pready);
  a_fields_in_reset :
  assert property (@(posedge clk) !fields_rst_n |=> (host_q == HostReset && command_q == '0
      && refused_q == '0));
  a_ready_copies_access :
  assert property (@(posedge clk) disable iff (apb_in_reset) pready == access_q);
  a_known_response :
  assert property (@(posedge clk) disable iff (apb_in_reset) !$isunknown({pready, pslverr}));

  // Mode commands and refusals
  for (genvar port = 0; port < PortCount; port++) begin : g_mode_checks
    a_command_pulse :
    assert property (@(posedge clk) disable iff (apb_in_reset)
        mode_command[port].valid |=> !mode_command[port].valid);
    a_command_from_write :
    assert property (@(posedge clk) disable iff (apb_in_reset) mode_command[port].valid |-> $past(
        command_write[port]
    ));
    a_refusal_sticks :
    assert property (@(posedge clk) disable iff (apb_in_reset) mode_refused[port] |=> refused_q[port]);
  end
  a_config_b_unused_bits :
  assert property (@(posedge clk) disable iff (apb_in_reset)
      host_q.config_b_base[ConfigWindowBits-1:1] == '0);
`endif

endmodule
