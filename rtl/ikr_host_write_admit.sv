// Admission of decoded host writes.
// A write is admitted once its ID is not outstanding at another target and its target has room,
// and goes to the bridge's error responder when its link was not available at the AW handshake or
// is not available at admission, because back-pressure can hold it in decode for a long time.
// The admitted count of the ID becomes the write's ticket, which orders its B against earlier
// writes of the same ID. The write counts run from the AW handshake, before the link is known, so
// a write counts toward every port and link until admission names its link. A port's count holds
// its limit, and a bifurcated port's link counts hold each link to half of it.
module ikr_host_write_admit
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_mode_e [PortCount-1:0] port_mode,
    input logic [LinkTargetCount-1:0] port_available,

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
    input logic             b_done_link,

    output logic            write_valid,
    input  logic            write_ready,
    output ikr_host_write_t write
);

  localparam int unsigned CountWidth = $clog2(Cfg.host_writes_per_port + 1);
  localparam int unsigned CfgCountWidth = $clog2(CfgWritesPerLink + 1);
  localparam int unsigned LocalCountWidth = $clog2(LocalRequests + 1);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned SplitWrites = Cfg.host_writes_per_port / LinkCount;

  logic [PortCount-1:0][CountWidth-1:0] port_writes;
  logic [PortCount-1:0] port_room;
  logic [PortCount-1:0] owned_b_done;
  logic [LinkTargetCount-1:0][CountWidth-1:0] link_writes;
  logic [LinkTargetCount-1:0] link_room;
  logic [LinkTargetCount-1:0] owned_link_b_done;
  logic [LinkTargetCount-1:0][CfgCountWidth-1:0] cfg_writes;
  logic [LocalCountWidth-1:0] local_writes;

  ikr_host_target_e target;
  logic [TargetWidth-1:0] link;
  logic available;
  ikr_host_write_t admitted;
  logic hold;
  logic room;
  logic queue_ready;
  logic accept;
  logic [$clog2(QueueDepth+1)-1:0] queue_count_unused;

  assign lookup_id = request.ax.id;
  assign link = link_target(request.port, request.link);

  // Target and form
  always_comb begin
    available = request.handshake_available[link] && port_available[link];
    target = (request.error || !available) ? TargetLocal : ikr_host_target_e'({1'b0, link});
    admitted = '0;
    admitted.owned = !request.error;
    admitted.port = request.port;
    admitted.link = request.link;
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
      room = !request.configuration || cfg_writes[link] != CfgCountWidth'(CfgWritesPerLink);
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
    for (int index = 0; index < LinkTargetCount; index++) begin
      owned_link_b_done[index] = b_done_valid && b_done_owned &&
          link_target(b_done_port, b_done_link) == TargetWidth'(index);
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

  // Writes per link, counted like the port's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_writes <= '0;
    end else begin
      for (int index = 0; index < LinkTargetCount; index++) begin
        logic release_other;
        release_other = accept && !(admitted.owned && link == TargetWidth'(index));
        link_writes[index] <= link_writes[index] + CountWidth'(aw_accepted)
            - CountWidth'(release_other) - CountWidth'(owned_link_b_done[index]);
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

    // An unbifurcated port's link counts hold nothing beyond the port's count
    for (int index = 0; index < LinkTargetCount; index++) begin
      case ({
        port_mode[index/LinkCount] == ModeBifurcated, aw_accepted, owned_link_b_done[index]
      })
        3'b110: link_room[index] = link_writes[index] < CountWidth'(SplitWrites - 1);
        3'b100, 3'b111: link_room[index] = link_writes[index] < CountWidth'(SplitWrites);
        default: link_room[index] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_room <= 1'b0;
    end else begin
      aw_room <= &port_room && &link_room;
    end
  end

  // Configuration and bridge-answered writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_writes   <= '0;
      local_writes <= '0;
    end else begin
      for (int index = 0; index < LinkTargetCount; index++) begin
        logic add_config;
        logic remove_config;
        add_config = accept && target == ikr_host_target_e'(index) && request.configuration;
        remove_config = b_done_valid && b_done_target == ikr_host_target_e'(index) && b_done_config;
        cfg_writes[index] <= cfg_writes[index] + CfgCountWidth'(add_config)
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
  logic [LinkTargetCount-1:0][31:0] link_admitted;
  logic [LinkTargetCount-1:0][31:0] link_answered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_total <= '0;
      admitted_total <= '0;
      owned_admitted <= '0;
      owned_answered <= '0;
      link_admitted <= '0;
      link_answered <= '0;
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
      for (int index = 0; index < LinkTargetCount; index++) begin
        link_admitted[index] <= link_admitted[index]
            + 32'(accept && admitted.owned && {request.port, request.link} == 2'(index));
        link_answered[index] <= link_answered[index]
            + 32'(b_done_valid && b_done_owned && {b_done_port, b_done_link} == 2'(index));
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
  end
  for (genvar index = 0; index < LinkTargetCount; index++) begin : g_link_check
    link_writes_match_handshakes :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(link_writes[index]) == link_admitted[index] - link_answered[index]
        + aw_total - admitted_total);
    link_writes_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_mode[index/LinkCount] == ModeBifurcated && $stable(
        port_mode
    ) |-> link_writes[index] <= CountWidth'(SplitWrites));
    cfg_writes_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_writes[index] <= CfgCountWidth'(CfgWritesPerLink));
  end
  unavailable_port_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !request.handshake_available[link] |-> target == TargetLocal);
  no_aw_without_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_accepted |-> aw_room);
  local_writes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      local_writes <= LocalCountWidth'(LocalRequests));
`endif

endmodule
