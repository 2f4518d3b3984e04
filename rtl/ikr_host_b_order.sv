// B release in per-ID order.
// Finished writes wait in one queue per source (posted and configuration writes of each link, and
// writes answered by the bridge), each in AW order. A queue head leaves once every earlier write
// of its ID has had its B, which the ID table shows as an answered count equal to its ticket.
// Ready heads are merged in turn between port 0, port 1 and unowned answers. A bridge answer for a
// port's request takes that port's turn, which it shares with the four queues of the port's links.
module ikr_host_b_order
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,

    input  logic              [LinkTargetCount-1:0] posted_valid,
    output logic              [LinkTargetCount-1:0] posted_ready,
    input  ikr_host_b_t       [LinkTargetCount-1:0] posted,
    input  logic              [LinkTargetCount-1:0] config_valid,
    output logic              [LinkTargetCount-1:0] config_ready,
    input  ikr_host_b_t       [LinkTargetCount-1:0] config_b,
    input  logic                                    local_valid,
    output logic                                    local_ready,
    input  ikr_host_local_b_t                       local_b,

    // ID table
    output logic [ResponseSources-1:0][ AxiIdWidth-1:0] head_id,
    input  logic [ResponseSources-1:0][TicketWidth-1:0] head_served,
    output logic                                        serve_valid,
    output logic [     AxiIdWidth-1:0]                  serve_id,

    output logic             b_done_valid,
    output ikr_host_target_e b_done_target,
    output logic             b_done_config,
    output logic             b_done_owned,
    output logic             b_done_port,
    output logic             b_done_link,

    output logic                  b_valid,
    input  logic                  b_ready,
    output logic [AxiIdWidth-1:0] b_id,
    output logic [           1:0] b_resp
);

  localparam int unsigned LocalSource = 2 * LinkTargetCount;
  localparam int unsigned SourceWidth = $clog2(ResponseSources);
  localparam int unsigned Owners = PortCount + 1;
  localparam int unsigned UnownedOwner = PortCount;
  localparam int unsigned OwnerWidth = $clog2(Owners);
  localparam int unsigned PortSources = 2 * LinkCount;  // posted and configuration of each link
  localparam int unsigned Members = PortSources + 1;  // and the bridge's answers
  localparam int unsigned LocalMember = PortSources;
  localparam int unsigned MemberWidth = $clog2(Members);

  logic [ResponseSources-1:0] head_valid;
  logic [ResponseSources-1:0] head_pop;
  ikr_host_b_t [ResponseSources-1:0] head;
  logic [ResponseSources-1:0] eligible;

  // Queues per source
  for (genvar link = 0; link < LinkTargetCount; link++) begin : g_link
    // Link B has writes only while bifurcated, and then half the port's
    localparam int unsigned PostedDepth = (link % LinkCount == LinkA) ? Cfg.host_writes_per_port
        : Cfg.host_writes_per_port / LinkCount;

    logic [$clog2(PostedDepth+1)-1:0] posted_count_unused;
    logic [$clog2(CfgWritesPerLink+1)-1:0] config_count_unused;

    ikr_fifo #(
        .item_t(ikr_host_b_t),
        .Depth (PostedDepth)
    ) u_posted_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (1'b0),
        .push_valid(posted_valid[link]),
        .push_ready(posted_ready[link]),
        .push_item (posted[link]),
        .pop_valid (head_valid[2*link]),
        .pop_ready (head_pop[2*link]),
        .pop_item  (head[2*link]),
        .count     (posted_count_unused)
    );

    ikr_fifo #(
        .item_t(ikr_host_b_t),
        .Depth (CfgWritesPerLink)
    ) u_config_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (1'b0),
        .push_valid(config_valid[link]),
        .push_ready(config_ready[link]),
        .push_item (config_b[link]),
        .pop_valid (head_valid[2*link+1]),
        .pop_ready (head_pop[2*link+1]),
        .pop_item  (head[2*link+1]),
        .count     (config_count_unused)
    );
  end

  logic [$clog2(LocalRequests+1)-1:0] local_count_unused;
  ikr_host_local_b_t local_head;

  ikr_fifo #(
      .item_t(ikr_host_local_b_t),
      .Depth (LocalRequests)
  ) u_local_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(local_valid),
      .push_ready(local_ready),
      .push_item (local_b),
      .pop_valid (head_valid[LocalSource]),
      .pop_ready (head_pop[LocalSource]),
      .pop_item  (local_head),
      .count     (local_count_unused)
  );

  assign head[LocalSource] = local_head.b;

  for (genvar source = 0; source < ResponseSources; source++) begin : g_eligible
    assign head_id[source]  = head[source].id;
    assign eligible[source] = head_valid[source] && head_served[source] == head[source].ticket;
  end

  // Turns by owner, then by queue within a port's turn
  logic load;
  logic [PortCount-1:0][Members-1:0] member_eligible;
  logic [PortCount-1:0] member_valid_unused;
  logic [PortCount-1:0][MemberWidth-1:0] port_member;
  logic [Owners-1:0] owner_eligible;
  logic chosen_valid;
  logic [OwnerWidth-1:0] chosen_owner;
  logic [SourceWidth-1:0] chosen;
  logic [SourceWidth-1:0] b_source;
  logic b_local;
  logic b_local_owned;
  logic b_local_port;
  logic b_local_link;

  assign load = !b_valid || b_ready;

  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      member_eligible[port] = {
        answer_takes_turn(eligible[LocalSource], local_head.owned, local_head.port, port),
        eligible[PortSources*port+:PortSources]
      };
      owner_eligible[port] = |member_eligible[port];
    end
    owner_eligible[UnownedOwner] = eligible[LocalSource] && !local_head.owned;
  end

  // Queue within each port's turn
  for (genvar port = 0; port < PortCount; port++) begin : g_member
    ikr_round_robin_pick #(
        .Count(Members)
    ) u_member_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .eligible  (member_eligible[port]),
        .advance   (load && chosen_valid && chosen_owner == OwnerWidth'(port)),
        .pick_valid(member_valid_unused[port]),
        .pick      (port_member[port])
    );
  end

  // Owner
  ikr_round_robin_pick #(
      .Count(Owners)
  ) u_owner_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (owner_eligible),
      .advance   (load && chosen_valid),
      .pick_valid(chosen_valid),
      .pick      (chosen_owner)
  );

  always_comb begin
    chosen = SourceWidth'(LocalSource);
    for (int port = 0; port < PortCount; port++) begin
      if (chosen_owner == OwnerWidth'(port) && port_member[port] != MemberWidth'(LocalMember)) begin
        chosen = SourceWidth'(PortSources * port) + SourceWidth'(port_member[port]);
      end
    end

    head_pop = '0;
    if (load && chosen_valid) begin
      head_pop[chosen] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid  <= 1'b0;
      b_source <= '0;
    end else if (load) begin
      b_valid <= chosen_valid;
      if (chosen_valid) begin
        b_source <= chosen;
      end
    end
  end

  // Owner of a bridge answer, for the per-port write count
  // Kept only when the local queue is picked, because its head is not valid otherwise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_local_owned <= 1'b0;
      b_local_port  <= 1'b0;
      b_local_link  <= 1'b0;
    end else if (load && chosen_valid && chosen == SourceWidth'(LocalSource)) begin
      b_local_owned <= local_head.owned;
      b_local_port  <= local_head.port;
      b_local_link  <= local_head.link;
    end
  end

  always_ff @(posedge clk) begin
    if (load && chosen_valid) begin
      b_id   <= head[chosen].id;
      b_resp <= head[chosen].resp;
    end
  end

  // Answered count moves at the handshake, so the next write of the ID waits until then
  assign serve_valid = b_valid && b_ready;
  assign serve_id = b_id;
  assign b_done_valid = serve_valid;
  assign b_local = b_source == SourceWidth'(LocalSource);
  assign b_done_target = b_local ? TargetLocal : ikr_host_target_e'({1'b0, b_source[2:1]});
  assign b_done_config = b_source[0] && !b_local;
  assign b_done_owned = b_local ? b_local_owned : 1'b1;
  assign b_done_port = b_local ? b_local_port : b_source[2];
  assign b_done_link = b_local ? b_local_link : b_source[1];

`ifndef SYNTHESIS
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> b_valid && $stable(
      b_id
  ) && $stable(
      b_resp
  ));
  chosen_is_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) load && chosen_valid |-> eligible[chosen]);
  one_head_per_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && chosen_valid && b_valid |-> b_id != head[chosen].id || b_ready);
`endif

endmodule
