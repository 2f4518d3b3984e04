// Admission of decoded host writes.
// A write is admitted once its ID is not outstanding at another target and its target has room,
// and goes to the bridge's error responder when its port was not available at the AW handshake or
// is not available at admission, because back-pressure can hold it in decode for a long time.
// The admitted count of the ID becomes the write's ticket, which orders its B against earlier
// writes of the same ID. The per-port write count runs from the AW handshake, before the port is
// known, so a write counts toward every port until admission names its port.
module ikr_host_write_admit
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [PortCount-1:0] port_available,

    // AW handshake
    input  logic aw_accepted,
    output logic aw_room,

    input  logic              request_valid,
    output logic              request_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ikr_host_request_t request,
    /* verilator lint_on UNUSEDSIGNAL */

    // ID table
    output logic             [ AxiIdWidth-1:0] lookup_id,
    input  logic             [TicketWidth-1:0] lookup_issued,
    input  logic                               lookup_busy,
    input  ikr_host_target_e                   lookup_target,
    output logic                               issue_valid,
    output ikr_host_target_e                   issue_target,

    // B sent
    input logic             b_done_valid,
    input ikr_host_target_e b_done_target,
    input logic             b_done_config,
    input logic             b_done_owned,
    input logic             b_done_port,

    output logic            write_valid,
    input  logic            write_ready,
    output ikr_host_write_t write
);

  localparam int unsigned CountWidth = $clog2(Cfg.host_writes_per_port + 1);
  localparam int unsigned CfgCountWidth = $clog2(CfgWritesPerPort + 1);
  localparam int unsigned LocalCountWidth = $clog2(LocalRequests + 1);
  localparam int unsigned QueueDepth = 4;

  logic [PortCount-1:0][CountWidth-1:0] port_writes;
  logic [PortCount-1:0] port_room;
  logic [PortCount-1:0] owned_b_done;
  logic [PortCount-1:0][CfgCountWidth-1:0] cfg_writes;
  logic [LocalCountWidth-1:0] local_writes;

  ikr_host_target_e target;
  logic available;
  ikr_host_write_t admitted;
  logic hold;
  logic room;
  logic queue_ready;
  logic accept;
  logic [$clog2(QueueDepth+1)-1:0] queue_count_unused;

  assign lookup_id = request.ax.id;

  // Target and form
  always_comb begin
    available = request.handshake_available[request.port] && port_available[request.port];
    target = (request.error || !available) ? TargetLocal : ikr_host_target_e'({1'b0, request.port});
    admitted = '0;
    admitted.owned = !request.error;
    admitted.port = request.port;
    admitted.id = request.ax.id;
    admitted.ticket = lookup_issued;
    admitted.addr = request.ax.addr;
    admitted.len = request.ax.len;
    admitted.size = request.ax.size;
    admitted.resp = request.error ? request.resp : AxiRespSlverr;
    if (target == TargetLocal) begin
      admitted.kind = WriteDrain;
    end else if (request.configuration) begin
      admitted.kind = WriteConfig;
    end else begin
      admitted.kind = WritePosted;
    end
  end

  // Same-ID hold and room
  always_comb begin
    hold = lookup_busy && (lookup_target != target);
    if (target == TargetLocal) begin
      room = local_writes != LocalCountWidth'(LocalRequests);
    end else begin
      room = !request.configuration || cfg_writes[request.port] != CfgCountWidth'(CfgWritesPerPort);
    end
  end

  assign accept = request_valid && !hold && room && queue_ready;
  assign request_ready = accept;
  assign issue_valid = accept;
  assign issue_target = target;

  // B handshake of an owned write, per port
  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      owned_b_done[port] = b_done_valid && b_done_owned && b_done_port == 1'(port);
    end
  end

  // Writes per port, from the AW handshake to the B handshake
  // A write in decode counts toward both ports. Admission takes it off every port but its own,
  // and a write the port owns stays counted until its B handshake, also while a B of its ID at
  // another target holds it in decode.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_writes <= '0;
    end else begin
      for (int port = 0; port < PortCount; port++) begin
        logic release_other;
        release_other = accept && !(admitted.owned && request.port == 1'(port));
        port_writes[port] <= port_writes[port] + CountWidth'(aw_accepted)
            - CountWidth'(release_other) - CountWidth'(owned_b_done[port]);
      end
    end
  end

  // Room for one more AW next cycle
  // Admission's release is left out of the select to keep it small. The room it frees shows one
  // cycle later.
  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      case ({
        aw_accepted, owned_b_done[port]
      })
        2'b10:   port_room[port] = port_writes[port] < CountWidth'(Cfg.host_writes_per_port - 1);
        2'b01:   port_room[port] = 1'b1;
        default: port_room[port] = port_writes[port] < CountWidth'(Cfg.host_writes_per_port);
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_room <= 1'b0;
    end else begin
      aw_room <= &port_room;
    end
  end

  // Configuration and bridge-answered writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_writes   <= '0;
      local_writes <= '0;
    end else begin
      for (int port = 0; port < PortCount; port++) begin
        logic add_config;
        logic remove_config;
        add_config = accept && target == ikr_host_target_e'(port) && request.configuration;
        remove_config = b_done_valid && b_done_target == ikr_host_target_e'(port) && b_done_config;
        cfg_writes[port] <= cfg_writes[port] + CfgCountWidth'(add_config)
            - CfgCountWidth'(remove_config);
      end
      local_writes <= local_writes + LocalCountWidth'(accept && target == TargetLocal)
          - LocalCountWidth'(b_done_valid && b_done_target == TargetLocal);
    end
  end

  // Admitted writes in AW order
  ikr_fifo #(
      .item_t(ikr_host_write_t),
      .Depth (QueueDepth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(accept),
      .push_ready(queue_ready),
      .push_item (admitted),
      .pop_valid (write_valid),
      .pop_ready (write_ready),
      .pop_item  (write),
      .count     (queue_count_unused)
  );

`ifndef SYNTHESIS
  // Handshake totals, so the count is checked against its definition
  logic [31:0] aw_total;
  logic [31:0] admitted_total;
  logic [PortCount-1:0][31:0] owned_admitted;
  logic [PortCount-1:0][31:0] owned_answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_total <= '0;
      admitted_total <= '0;
      owned_admitted <= '0;
      owned_answered <= '0;
    end else begin
      aw_total <= aw_total + 32'(aw_accepted);
      admitted_total <= admitted_total + 32'(accept);
      for (int port = 0; port < PortCount; port++) begin
        owned_admitted[port] <= owned_admitted[port]
            + 32'(accept && admitted.owned && request.port == 1'(port));
        // Spelled out again instead of taking owned_b_done, so that a fault in that vector
        // shows in port_writes_match_handshakes.
        owned_answered[port] <= owned_answered[port]
            + 32'(b_done_valid && b_done_owned && b_done_port == 1'(port));
      end
    end
  end

  for (genvar port = 0; port < PortCount; port++) begin : g_check
    port_writes_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_writes[port] <= CountWidth'(Cfg.host_writes_per_port));
    // Accepted on AW for the port, or not yet decoded, less the port's B handshakes
    port_writes_match_handshakes :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(port_writes[port]) == owned_admitted[port] - owned_answered[port]
        + aw_total - admitted_total);
    cfg_writes_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_writes[port] <= CfgCountWidth'(CfgWritesPerPort));
  end
  unavailable_port_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !request.handshake_available[request.port] |-> target == TargetLocal);
  no_aw_without_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_accepted |-> aw_room);
  local_writes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_writes <= LocalCountWidth'(LocalRequests));
`endif

endmodule
