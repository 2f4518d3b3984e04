// APB4 register file: global block at 0x000 and one block of 0x100 bytes per port.
// The setup phase registers the read data and the decode, so every transfer completes in its
// access phase with no wait state. Writes take effect in the access phase, byte by byte.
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
    output ikr_port_control_t [PortCount-1:0] port_control,
    input ikr_port_status_t [PortCount-1:0] port_status,
    output ikr_host_control_t host_control
);

  localparam int unsigned OffsetWidth = 6;
  localparam int unsigned BlockWidth = ApbAddrWidth - OffsetWidth - 2;

  // Global block word offsets
  localparam int unsigned RegId = 'h00;
  localparam int unsigned RegBuild = 'h01;
  localparam int unsigned RegMmio = 'h04;  // four words per port
  localparam int unsigned MmioWords = 4;
  localparam int unsigned PortIndexWidth = (PortCount > 1) ? $clog2(PortCount) : 1;
  localparam int unsigned RegConfigBaseLow = RegMmio + MmioWords * PortCount;
  localparam int unsigned RegConfigBaseHigh = RegConfigBaseLow + 1;
  localparam int unsigned RegAdmission = RegConfigBaseHigh + 1;

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h494B_0100;
  localparam int unsigned ConfigWindowBits = 29;  // 512 MB

  localparam ikr_host_control_t HostReset = '{
      mmio_base: '1,
      mmio_limit: '0,
      config_base: '0,
      admission_timeout: 16'd3200
  };

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  logic [BlockWidth-1:0] block;
  logic [OffsetWidth-1:0] offset;
  logic sample;
  logic write_valid;
  logic pready_q;
  logic pslverr_q;
  logic [ApbDataWidth-1:0] prdata_q;

  assign block = paddr[ApbAddrWidth-1-:BlockWidth];
  assign offset = paddr[OffsetWidth+1:2];

  // An access phase whose setup was not seen (presetn released in between) gets one wait state
  assign sample = psel && !pready_q;
  assign write_valid = psel && penable && pwrite && pready_q;

  // ---------------------------------------------------------------------------
  // Port blocks
  // ---------------------------------------------------------------------------
  logic [PortCount-1:0][ApbDataWidth-1:0] port_read_data;
  logic [PortCount-1:0] port_read_hit;

  for (genvar port = 0; port < PortCount; port++) begin : g_port
    ikr_reg_port #(
        .OffsetWidth(OffsetWidth)
    ) u_reg_port (
        .clk         (clk),
        .presetn     (presetn),
        .offset      (offset),
        .write_valid (write_valid && (int'(block) == port + 1)),
        .write_data  (pwdata),
        .write_strobe(pstrb),
        .read_data   (port_read_data[port]),
        .read_hit    (port_read_hit[port]),
        .control     (port_control[port]),
        .status      (port_status[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Global block
  // ---------------------------------------------------------------------------
  ikr_host_control_t host_q;
  logic [ApbDataWidth-1:0] build_value;
  logic [ApbDataWidth-1:0] global_value;
  logic global_hit;
  logic [ApbDataWidth-1:0] global_merged;
  logic [PortIndexWidth-1:0] mmio_port;

  assign build_value = {
    16'(Cfg.replay_depth), 6'd0, Cfg.selective_replay, Cfg.fec_enable, 4'd0, 4'(PortCount)
  };

  // Four words per port from RegMmio on
  assign mmio_port = PortIndexWidth'(offset[OffsetWidth-1:2] - 1'b1);

  always_comb begin
    global_value = '0;
    global_hit   = 1'b1;
    if (int'(offset) == RegId) begin
      global_value = IdValue;
    end else if (int'(offset) == RegBuild) begin
      global_value = build_value;
    end else if (int'(offset) >= RegMmio && int'(offset) < RegConfigBaseLow) begin
      // Base low, base high, limit low, limit high
      unique case (offset[1:0])
        2'd0: global_value = host_q.mmio_base[mmio_port][31:0];
        2'd1: global_value = host_q.mmio_base[mmio_port][63:32];
        2'd2: global_value = host_q.mmio_limit[mmio_port][31:0];
        default: global_value = host_q.mmio_limit[mmio_port][63:32];
      endcase
    end else if (int'(offset) == RegConfigBaseLow) begin
      global_value = host_q.config_base[31:0];
    end else if (int'(offset) == RegConfigBaseHigh) begin
      global_value = host_q.config_base[63:32];
    end else if (int'(offset) == RegAdmission) begin
      global_value[15:0] = host_q.admission_timeout;
    end else begin
      global_hit = 1'b0;
    end
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    assign global_merged[8*lane+:8] = pstrb[lane] ? pwdata[8*lane+:8] : global_value[8*lane+:8];
  end

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      host_q <= HostReset;
    end else if (write_valid && block == '0) begin
      if (int'(offset) >= RegMmio && int'(offset) < RegConfigBaseLow) begin
        unique case (offset[1:0])
          2'd0: host_q.mmio_base[mmio_port][31:0] <= global_merged;
          2'd1: host_q.mmio_base[mmio_port][63:32] <= global_merged;
          2'd2: host_q.mmio_limit[mmio_port][31:0] <= global_merged;
          default: host_q.mmio_limit[mmio_port][63:32] <= global_merged;
        endcase
      end else if (int'(offset) == RegConfigBaseLow) begin
        host_q.config_base[31:0] <= {global_merged[31:ConfigWindowBits], ConfigWindowBits'(0)};
      end else if (int'(offset) == RegConfigBaseHigh) begin
        host_q.config_base[63:32] <= global_merged;
      end else if (int'(offset) == RegAdmission) begin
        host_q.admission_timeout <= global_merged[15:0];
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
    for (int port = 0; port < PortCount; port++) begin
      if (int'(block) == port + 1) begin
        read_value = port_read_data[port];
        read_hit   = port_read_hit[port];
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
  // Requester side of APB4
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!presetn) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!presetn) (psel && !penable) |=> (psel && penable));
  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!presetn) (psel && penable && !pready) |=> ($stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )));
  a_stable_setup_to_access :
  assert property (@(posedge clk) disable iff (!presetn) (psel && !penable) |=> ($stable(
      paddr
  ) && $stable(
      pwrite
  )));

  // Completer side
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!presetn) pready |-> (psel && penable));
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!presetn) pslverr |-> pready);
  a_one_cycle_ready :
  assert property (@(posedge clk) disable iff (!presetn) pready |=> !pready);
  a_no_wait_after_setup :
  assert property (@(posedge clk) disable iff (!presetn) (psel && !penable && !pready) |=> pready);
  a_known_response :
  assert property (@(posedge clk) disable iff (!presetn) !$isunknown({pready, pslverr}));
`endif

endmodule
