// R channel of the host slave: the bridge's own read answers and the merge of all R sources.
// Reads the bridge answers alone (DECERR, unsupported forms, unavailable links) are played out one
// beat per cycle. Beats are then merged one at a time in turns between port 0, port 1 and unowned
// answers. Within a port's turn its two links and the bridge's answers for the port take turns,
// and a member's turn passes only when another member of the port contends.
module ikr_host_r_merge
  import ikr_pkg::*;
  import ikr_host_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        [LinkTargetCount-1:0] link_valid,
    output logic        [LinkTargetCount-1:0] link_ready,
    input  ikr_host_r_t [LinkTargetCount-1:0] link_beat,

    input  logic                 local_read_valid,
    output logic                 local_read_ready,
    input  ikr_host_local_read_t local_read,

    output logic        r_valid,
    input  logic        r_ready,
    output ikr_host_r_t r
);

  localparam int unsigned RSources = LinkTargetCount + 1;
  localparam int unsigned LocalRSource = LinkTargetCount;
  localparam int unsigned RSourceWidth = $clog2(RSources);
  localparam int unsigned ROwners = PortCount + 1;
  localparam int unsigned UnownedROwner = PortCount;
  localparam int unsigned ROwnerWidth = $clog2(ROwners);
  localparam int unsigned LocalOutputDepth = 2;

  logic [RSources-1:0] source_valid;
  logic [RSources-1:0] source_pop;
  ikr_host_r_t [RSources-1:0] source;

  assign source_valid[LinkTargetCount-1:0] = link_valid;
  assign link_ready = source_pop[LinkTargetCount-1:0];
  assign source[LinkTargetCount-1:0] = link_beat;

  // Reads answered by the bridge
  logic local_head_valid;
  logic local_head_pop;
  ikr_host_local_read_t local_head;
  logic [AxiLenWidth-1:0] local_beat;
  logic local_output_ready;
  logic local_emit;
  logic local_last;
  logic [$clog2(LocalRequests+1)-1:0] local_read_count_unused;
  logic [$clog2(LocalOutputDepth+1)-1:0] local_output_count_unused;

  typedef struct packed {
    logic        owned;
    logic        port;
    ikr_host_r_t beat;
  } local_beat_t;

  local_beat_t local_output;

  ikr_fifo #(
      .item_t(ikr_host_local_read_t),
      .Depth (LocalRequests)
  ) u_local_reads (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(local_read_valid),
      .push_ready(local_read_ready),
      .push_item (local_read),
      .pop_valid (local_head_valid),
      .pop_ready (local_head_pop),
      .pop_item  (local_head),
      .count     (local_read_count_unused)
  );

  assign local_emit = local_head_valid && local_output_ready;
  assign local_last = local_beat == local_head.len;
  assign local_head_pop = local_emit && local_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_beat <= '0;
    end else if (local_emit) begin
      local_beat <= local_last ? '0 : local_beat + 1'b1;
    end
  end

  ikr_fifo #(
      .item_t(local_beat_t),
      .Depth (LocalOutputDepth)
  ) u_local_output (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push_valid(local_emit),
      .push_ready(local_output_ready),
      .push_item(
      '{
          owned: local_head.owned,
          port: local_head.port,
          beat: '{id: local_head.id, data: '0, resp: local_head.resp, last: local_last}
      }
      ),
      .pop_valid(source_valid[LocalRSource]),
      .pop_ready(source_pop[LocalRSource]),
      .pop_item(local_output),
      .count(local_output_count_unused)
  );

  assign source[LocalRSource] = local_output.beat;

  // Turns
  // The turns go to port 0, port 1 and unowned answers (DECERR, unsupported forms). Within a
  // port's turn its two links and the SLVERRs the bridge gives for the port's requests take turns,
  // so a contained link's flush and its new SLVERRs never squeeze the other port. We split the
  // port's turn rather than give each link a turn of its own, because five turns would stretch a
  // 512-beat flush past 2,000 cycles.
  localparam int unsigned TurnMembers = LinkCount + 1;  // the links' beats, then the bridge's answers
  localparam int unsigned LocalMember = LinkCount;
  localparam int unsigned MemberWidth = $clog2(TurnMembers);

  logic r_load;
  logic [ROwners-1:0] owner_valid;
  logic [PortCount-1:0][TurnMembers-1:0] member_valid;
  logic [PortCount-1:0][MemberWidth-1:0] member;
  logic chosen_valid;
  logic [ROwnerWidth-1:0] chosen_owner;
  logic [RSourceWidth-1:0] chosen;

  assign r_load = !r_valid || r_ready;

  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      member_valid[port] = {
        answer_takes_turn(source_valid[LocalRSource], local_output.owned, local_output.port, port),
        source_valid[LinkCount*port+:LinkCount]
      };
      owner_valid[port] = |member_valid[port];
    end
    owner_valid[UnownedROwner] = source_valid[LocalRSource] && !local_output.owned;
  end

  ikr_round_robin_pick #(
      .Count(ROwners)
  ) u_owner_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (owner_valid),
      .advance   (r_load && chosen_valid),
      .pick_valid(chosen_valid),
      .pick      (chosen_owner)
  );

  // Source within the owner's turn, which passes only when two or more contend
  for (genvar port = 0; port < PortCount; port++) begin : g_turn
    logic member_valid_unused;
    logic member_advance;

    assign member_advance = r_load && chosen_valid && chosen_owner == ROwnerWidth'(port)
        && (member_valid[port] & (member_valid[port] - 1'b1)) != '0;

    ikr_round_robin_pick #(
        .Count(TurnMembers)
    ) u_member_pick (
        .clk       (clk),
        .rst_n     (rst_n),
        .eligible  (member_valid[port]),
        .advance   (member_advance),
        .pick_valid(member_valid_unused),
        .pick      (member[port])
    );
  end

  always_comb begin
    chosen = RSourceWidth'(LocalRSource);
    for (int port = 0; port < PortCount; port++) begin
      if (chosen_owner == ROwnerWidth'(port) && member[port] != MemberWidth'(LocalMember)) begin
        chosen = RSourceWidth'(LinkCount * port) + RSourceWidth'(member[port]);
      end
    end

    source_pop = '0;
    if (r_load && chosen_valid) begin
      source_pop[chosen] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else if (r_load) begin
      r_valid <= chosen_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_load && chosen_valid) begin
      r <= source[chosen];
    end
  end


`ifndef SYNTHESIS
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && !r_ready |=> r_valid && $stable(
      r
  ));
  chosen_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) r_load && chosen_valid |-> source_valid[chosen]);
  one_pop_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(source_pop));
  local_answer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) local_emit |-> local_beat <= local_head.len);
`endif

endmodule
