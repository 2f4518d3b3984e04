// Address decode of one host request channel (AW or AR).
// The request is registered at the handshake, its byte range is computed in the next stage and
// the window compares in the stage after that. The decoded request waits in the last stage until
// the admission logic takes it. The caller can hold the handshake off (ax_room low) for a limit
// counted from the handshake. Link availability is sampled at the handshake and travels with the
// request, so a link that was not available then refuses the request however long it waits. Link
// B windows come after every link A window and decode to nothing while their port is unbifurcated.
module ikr_host_decode
  import ikr_pkg::*;
  import ikr_host_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [LinkTargetCount-1:0][AddrWidth-1:0] mmio_base,
    input logic [LinkTargetCount-1:0][AddrWidth-1:0] mmio_limit,
    input logic [AddrWidth-1:ConfigWindowBits] config_base,
    input logic [AddrWidth-1:ConfigWindowBits] config_b_base,
    input logic config_b_enable,
    input ikr_port_mode_e [PortCount-1:0] port_mode,
    input logic [LinkTargetCount-1:0] port_available,

    input  logic         ax_room,
    input  logic         ax_valid,
    output logic         ax_ready,
    input  ikr_host_ax_t ax,

    output logic              request_valid,
    input  logic              request_ready,
    output ikr_host_request_t request
);

  localparam int unsigned SpanWidth = PageWidth + 4;
  localparam int unsigned MaxSize = $clog2(BeatBytes);
  localparam int unsigned ConfigSelectBit = 28;
  localparam int unsigned ConfigMaxSize = 2;

  logic running;

  logic input_valid;
  ikr_host_ax_t input_ax;
  logic [LinkTargetCount-1:0] input_available;
  logic range_valid;
  ikr_host_ax_t range_ax;
  logic [LinkTargetCount-1:0] range_available;
  logic [SpanWidth-1:0] range_end;
  logic range_unsupported;
  logic range_config_bad;
  logic [SpanWidth-1:0] span_end;
  logic span_unsupported;
  logic span_config_bad;

  logic input_ready;
  logic range_ready;
  logic decode_ready;

  assign decode_ready = !request_valid || request_ready;
  assign range_ready = !range_valid || decode_ready;
  assign input_ready = !input_valid || range_ready;
  assign ax_ready = running && input_ready && ax_room;

  // Running flag keeps ready low in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_valid <= 1'b0;
    end else if (input_ready) begin
      input_valid <= ax_valid && ax_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (ax_valid && ax_ready) begin
      input_ax <= ax;
      input_available <= port_available;
    end
  end

  // Byte range of the burst
  always_comb begin
    logic [PageWidth-1:0] size_mask;
    logic [PageWidth-1:0] aligned;
    logic [SpanWidth-1:0] total;
    size_mask = (PageWidth'(1) << input_ax.size) - 1'b1;
    aligned = input_ax.addr[PageWidth-1:0] & ~size_mask;
    total = SpanWidth'({1'b0, input_ax.len} + 1'b1) << input_ax.size;
    span_end = SpanWidth'(aligned) + total - 1'b1;
    span_unsupported = (input_ax.size > 3'(MaxSize))
        || (input_ax.burst == AxiBurstWrap)
        || (input_ax.burst == 2'b11)
        || (input_ax.burst == AxiBurstFixed && input_ax.len != '0);
    span_config_bad = (input_ax.len != '0) || (input_ax.size > 3'(ConfigMaxSize));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid <= 1'b0;
    end else if (range_ready) begin
      range_valid <= input_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (range_ready && input_valid) begin
      range_ax <= input_ax;
      range_available <= input_available;
      range_end <= span_end;
      range_unsupported <= span_unsupported;
      range_config_bad <= span_config_bad;
    end
  end

  // Window compares
  ikr_host_request_t decoded;
  logic [PortCount-1:0][AddrWidth-1:0] base_a;
  logic [PortCount-1:0][AddrWidth-1:0] limit_a;
  logic [PortCount-1:0][AddrWidth-1:0] base_b;
  logic [PortCount-1:0][AddrWidth-1:0] limit_b;

  for (genvar port = 0; port < PortCount; port++) begin : g_window
    assign base_a[port]  = mmio_base[LinkCount*port+LinkA];
    assign limit_a[port] = mmio_limit[LinkCount*port+LinkA];
    assign base_b[port]  = mmio_base[LinkCount*port+LinkB];
    assign limit_b[port] = mmio_limit[LinkCount*port+LinkB];
  end

  always_comb begin
    logic crosses;
    logic [AddrWidth-1:0] last_address;
    logic config_hit;
    logic config_b_hit;
    logic [PortCount-1:0] mmio_hit;
    logic [PortCount-1:0] mmio_inside;
    logic [PortCount-1:0] mmio_b_hit;
    logic [PortCount-1:0] mmio_b_inside;
    crosses = range_end[SpanWidth-1:PageWidth] != '0;
    last_address = {range_ax.addr[AddrWidth-1:PageWidth], range_end[PageWidth-1:0]};
    config_hit = range_ax.addr[AddrWidth-1:ConfigWindowBits] == config_base;
    config_b_hit = config_b_enable && range_ax.addr[AddrWidth-1:ConfigWindowBits] == config_b_base
        && port_mode[range_ax.addr[ConfigSelectBit]] == ModeBifurcated;
    for (int port = 0; port < PortCount; port++) begin
      mmio_hit[port] = (range_ax.addr >= base_a[port]) && (range_ax.addr <= limit_a[port]);
      mmio_inside[port] = !crosses && (last_address <= limit_a[port]);
      mmio_b_hit[port] = (range_ax.addr >= base_b[port]) && (range_ax.addr <= limit_b[port])
          && port_mode[port] == ModeBifurcated;
      mmio_b_inside[port] = !crosses && (last_address <= limit_b[port]);
    end

    decoded = '0;
    decoded.ax = range_ax;
    decoded.last_offset = range_end[PageWidth-1:0];
    decoded.resp = AxiRespSlverr;
    decoded.handshake_available = range_available;
    if (config_hit) begin
      decoded.port = range_ax.addr[ConfigSelectBit];
      decoded.configuration = 1'b1;
      decoded.error = range_unsupported || range_config_bad;
    end else if (mmio_hit[0]) begin
      decoded.port  = 1'b0;
      decoded.error = range_unsupported || !mmio_inside[0];
    end else if (mmio_hit[1]) begin
      decoded.port  = 1'b1;
      decoded.error = range_unsupported || !mmio_inside[1];
    end else if (config_b_hit) begin
      decoded.port = range_ax.addr[ConfigSelectBit];
      decoded.link = 1'(LinkB);
      decoded.configuration = 1'b1;
      decoded.error = range_unsupported || range_config_bad;
    end else if (mmio_b_hit[0]) begin
      decoded.port  = 1'b0;
      decoded.link  = 1'(LinkB);
      decoded.error = range_unsupported || !mmio_b_inside[0];
    end else if (mmio_b_hit[1]) begin
      decoded.port  = 1'b1;
      decoded.link  = 1'(LinkB);
      decoded.error = range_unsupported || !mmio_b_inside[1];
    end else begin
      decoded.error = 1'b1;
      decoded.resp  = AxiRespDecerr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else if (decode_ready) begin
      request_valid <= range_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_ready && range_valid) begin
      request <= decoded;
    end
  end

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && !request_ready |=> request_valid && $stable(
      request
  ));
  no_ready_before_running :
  assert property (@(posedge clk) !running |-> !ax_ready);
  link_b_only_bifurcated :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_ready && range_valid && !decoded.error && decoded.link == 1'(LinkB)
      |-> port_mode[decoded.port] == ModeBifurcated);
  link_a_decode_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_ready && range_valid && decoded.link == 1'(LinkB)
      |-> range_ax.addr[AddrWidth-1:ConfigWindowBits] != config_base);
`endif

endmodule
