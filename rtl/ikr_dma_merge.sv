// DMA master merge of one port: joins the AXI4 masters of its two link cores into the port's one
// master. AR and AW take turns between the cores, W follows the AW order one whole burst at a time,
// and R and B go back by the top ID bit, which names the core. The merge keeps per-core counts of
// owed W beats and outstanding requests, so that a core in reset is drained here: its owed bursts
// end with zero-strobe beats, its R and B are sunk, and its reset is held until the counts are zero.
module ikr_dma_merge
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type core_req_t = ikr_axi_req_t,
    parameter type core_resp_t = ikr_axi_resp_t,
    parameter type port_req_t = ikr_dma_req_t,
    parameter type port_resp_t = ikr_dma_resp_t
) (
    input logic clk,
    input logic rst_n,

    // Link cores, index 0 the x8 core
    input  core_req_t  [LinkCount-1:0] core_req,
    output core_resp_t [LinkCount-1:0] core_resp,
    input  logic       [LinkCount-1:0] core_in_reset,
    output logic       [LinkCount-1:0] drain_hold,
    output logic       [LinkCount-1:0] core_outstanding,

    // Port master
    output port_req_t  port_req,
    input  port_resp_t port_resp
);

  localparam int unsigned CoreIdWidth = $bits(core_req[0].ar.id);
  localparam int unsigned PortIdWidth = $bits(port_req.ar.id);
  localparam int unsigned CoreBit = PortIdWidth - 1;
  localparam int unsigned SliceDepth = 2;
  localparam int unsigned SliceCountWidth = $clog2(SliceDepth + 1);
  localparam int unsigned BurstQueueDepth = 4;
  localparam int unsigned BurstCountWidth = $clog2(BurstQueueDepth + 1);
  localparam int unsigned AddressedWidth = $clog2(BurstQueueDepth + 2 * SliceDepth + 1);
  localparam int unsigned MaxBurstBeats = 1 << AxiLenWidth;
  localparam int unsigned OwedWidth = $clog2(BurstQueueDepth * MaxBurstBeats + 1);
  localparam int unsigned ReadCountWidth = $clog2(Cfg.dma_reads + 1) + 1;
  localparam int unsigned WriteCountWidth = $clog2(Cfg.dma_writes + 1) + 1;
  localparam int unsigned CoreWidth = $clog2(LinkCount);

  typedef type (port_req.ar) port_ax_t;
  typedef type (port_req.w) port_w_t;
  typedef type (port_resp.r) port_r_t;
  typedef type (port_resp.b) port_b_t;

  typedef struct packed {
    logic [CoreWidth-1:0]   core;
    logic [AxiLenWidth-1:0] len;
  } burst_t;

  logic [LinkCount-1:0][ReadCountWidth-1:0] reads_outstanding;
  logic [LinkCount-1:0][WriteCountWidth-1:0] writes_outstanding;
  logic [LinkCount-1:0][OwedWidth-1:0] beats_owed;
  logic [LinkCount-1:0] read_room;
  logic [LinkCount-1:0] write_room;

  // The counts are a bit wider than a master's own limits, and a full count stops its core
  // instead of wrapping
  for (genvar core = 0; core < LinkCount; core++) begin : g_room
    assign read_room[core]  = reads_outstanding[core] != '1;
    assign write_room[core] = writes_outstanding[core] != '1;
  end

  // ---------------------------------------------------------------------------
  // AR: turns between the cores into the port's AR register
  // ---------------------------------------------------------------------------
  logic [LinkCount-1:0] ar_eligible;
  logic ar_pick_valid;
  logic [CoreWidth-1:0] ar_pick;
  logic ar_take;
  logic ar_slice_ready;
  port_ax_t ar_staged;
  port_ax_t ar_out;
  logic [SliceCountWidth-1:0] ar_slice_count_unused;

  for (genvar core = 0; core < LinkCount; core++) begin : g_ar_eligible
    assign ar_eligible[core] = core_req[core].ar_valid && !core_in_reset[core] && read_room[core];
  end

  ikr_round_robin_pick #(
      .Count(LinkCount)
  ) u_ar_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (ar_eligible),
      .advance   (ar_take),
      .pick_valid(ar_pick_valid),
      .pick      (ar_pick)
  );

  assign ar_take = ar_pick_valid && ar_slice_ready;

  always_comb begin
    ar_staged = '0;
    ar_staged.id = PortIdWidth'({ar_pick, core_req[ar_pick].ar.id});
    ar_staged.addr = core_req[ar_pick].ar.addr;
    ar_staged.len = core_req[ar_pick].ar.len;
    ar_staged.size = core_req[ar_pick].ar.size;
    ar_staged.burst = core_req[ar_pick].ar.burst;
    ar_staged.lock = core_req[ar_pick].ar.lock;
    ar_staged.cache = core_req[ar_pick].ar.cache;
    ar_staged.prot = core_req[ar_pick].ar.prot;
    ar_staged.qos = core_req[ar_pick].ar.qos;
    ar_staged.region = core_req[ar_pick].ar.region;
  end

  ikr_fifo #(
      .item_t(port_ax_t),
      .Depth (SliceDepth)
  ) u_ar_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(ar_take),
      .push_ready(ar_slice_ready),
      .push_item (ar_staged),
      .pop_valid (port_req.ar_valid),
      .pop_ready (port_resp.ar_ready),
      .pop_item  (ar_out),
      .count     (ar_slice_count_unused)
  );

  // ---------------------------------------------------------------------------
  // AW: turns between the cores, each taken AW queues its burst for W
  // ---------------------------------------------------------------------------
  logic [LinkCount-1:0] aw_eligible;
  logic aw_pick_valid;
  logic [CoreWidth-1:0] aw_pick;
  logic aw_take;
  logic aw_slice_ready;
  logic burst_push_ready;
  port_ax_t aw_staged;
  port_ax_t aw_out;
  logic [SliceCountWidth-1:0] aw_slice_count_unused;

  for (genvar core = 0; core < LinkCount; core++) begin : g_aw_eligible
    assign aw_eligible[core] = core_req[core].aw_valid && !core_in_reset[core] && write_room[core];
  end

  ikr_round_robin_pick #(
      .Count(LinkCount)
  ) u_aw_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (aw_eligible),
      .advance   (aw_take),
      .pick_valid(aw_pick_valid),
      .pick      (aw_pick)
  );

  assign aw_take = aw_pick_valid && aw_slice_ready && burst_push_ready;

  always_comb begin
    aw_staged = '0;
    aw_staged.id = PortIdWidth'({aw_pick, core_req[aw_pick].aw.id});
    aw_staged.addr = core_req[aw_pick].aw.addr;
    aw_staged.len = core_req[aw_pick].aw.len;
    aw_staged.size = core_req[aw_pick].aw.size;
    aw_staged.burst = core_req[aw_pick].aw.burst;
    aw_staged.lock = core_req[aw_pick].aw.lock;
    aw_staged.cache = core_req[aw_pick].aw.cache;
    aw_staged.prot = core_req[aw_pick].aw.prot;
    aw_staged.qos = core_req[aw_pick].aw.qos;
    aw_staged.region = core_req[aw_pick].aw.region;
  end

  ikr_fifo #(
      .item_t(port_ax_t),
      .Depth (SliceDepth)
  ) u_aw_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(aw_take),
      .push_ready(aw_slice_ready),
      .push_item (aw_staged),
      .pop_valid (port_req.aw_valid),
      .pop_ready (port_resp.aw_ready),
      .pop_item  (aw_out),
      .count     (aw_slice_count_unused)
  );

  // ---------------------------------------------------------------------------
  // W: the head burst owns W until its last beat
  // ---------------------------------------------------------------------------
  burst_t burst_in;
  logic burst_valid;
  burst_t burst;
  logic burst_done;
  logic [BurstCountWidth-1:0] burst_count_unused;
  logic [AxiLenWidth-1:0] w_beat;
  logic w_last;
  logic w_drain;
  logic w_source_valid;
  logic w_take;
  logic w_slice_ready;
  port_w_t w_staged;
  port_w_t w_out;
  logic [SliceCountWidth-1:0] w_slice_count_unused;
  logic w_out_valid;
  logic w_out_ready;
  logic w_addressed;
  logic [AddressedWidth-1:0] addressed_bursts;

  assign burst_in = '{core: aw_pick, len: core_req[aw_pick].aw.len};

  ikr_fifo #(
      .item_t(burst_t),
      .Depth (BurstQueueDepth)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(aw_take),
      .push_ready(burst_push_ready),
      .push_item (burst_in),
      .pop_valid (burst_valid),
      .pop_ready (burst_done),
      .pop_item  (burst),
      .count     (burst_count_unused)
  );

  // A core in reset sends nothing, so we finish its burst with zero-strobe beats
  assign w_drain = core_in_reset[burst.core];
  assign w_source_valid = burst_valid && (w_drain || core_req[burst.core].w_valid);
  assign w_take = w_source_valid && w_slice_ready;
  assign w_last = (w_beat == burst.len);
  assign burst_done = w_take && w_last;

  always_comb begin
    w_staged = '0;
    if (!w_drain) begin
      w_staged.data = core_req[burst.core].w.data;
      w_staged.strb = core_req[burst.core].w.strb;
    end
    w_staged.last = w_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (w_take) begin
      w_beat <= w_last ? '0 : w_beat + 1'b1;
    end
  end

  ikr_fifo #(
      .item_t(port_w_t),
      .Depth (SliceDepth)
  ) u_w_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(w_take),
      .push_ready(w_slice_ready),
      .push_item (w_staged),
      .pop_valid (w_out_valid),
      .pop_ready (w_out_ready),
      .pop_item  (w_out),
      .count     (w_slice_count_unused)
  );

  // A burst's beats leave only once the port has accepted its AW, which the DMA master's
  // interface promises. AW and W are both in burst order, so a count of accepted AWs whose WLAST
  // has not gone yet is enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addressed_bursts <= '0;
    end else begin
      addressed_bursts <= addressed_bursts
          + AddressedWidth'(port_req.aw_valid && port_resp.aw_ready)
          - AddressedWidth'(port_req.w_valid && port_resp.w_ready && w_out.last);
    end
  end

  assign w_addressed = (addressed_bursts != '0);
  assign port_req.w_valid = w_out_valid && w_addressed;
  assign w_out_ready = port_resp.w_ready && w_addressed;

  // ---------------------------------------------------------------------------
  // R and B: registered, then returned by the core bit or sunk for a core in reset
  // ---------------------------------------------------------------------------
  logic r_head_valid;
  port_r_t r_head;
  logic [CoreWidth-1:0] r_core;
  logic r_pop;
  logic [SliceCountWidth-1:0] r_slice_count_unused;
  logic b_head_valid;
  port_b_t b_head;
  logic [CoreWidth-1:0] b_core;
  logic b_pop;
  logic [SliceCountWidth-1:0] b_slice_count_unused;

  ikr_fifo #(
      .item_t(port_r_t),
      .Depth (SliceDepth)
  ) u_r_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(port_resp.r_valid),
      .push_ready(port_req.r_ready),
      .push_item (port_resp.r),
      .pop_valid (r_head_valid),
      .pop_ready (r_pop),
      .pop_item  (r_head),
      .count     (r_slice_count_unused)
  );

  ikr_fifo #(
      .item_t(port_b_t),
      .Depth (SliceDepth)
  ) u_b_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(port_resp.b_valid),
      .push_ready(port_req.b_ready),
      .push_item (port_resp.b),
      .pop_valid (b_head_valid),
      .pop_ready (b_pop),
      .pop_item  (b_head),
      .count     (b_slice_count_unused)
  );

  assign r_core = r_head.id[CoreBit];
  assign b_core = b_head.id[CoreBit];
  assign r_pop  = r_head_valid && (core_in_reset[r_core] || core_req[r_core].r_ready);
  assign b_pop  = b_head_valid && (core_in_reset[b_core] || core_req[b_core].b_ready);

  // ---------------------------------------------------------------------------
  // Port request
  // ---------------------------------------------------------------------------
  always_comb begin
    port_req.ar = ar_out;
    port_req.aw = aw_out;
    port_req.w  = w_out;
  end

  // ---------------------------------------------------------------------------
  // Core responses
  // ---------------------------------------------------------------------------
  for (genvar core = 0; core < LinkCount; core++) begin : g_core_resp
    logic live;

    assign live = !core_in_reset[core];

    always_comb begin
      core_resp[core] = '0;
      core_resp[core].ar_ready = live && ar_take && (ar_pick == CoreWidth'(core));
      core_resp[core].aw_ready = live && aw_take && (aw_pick == CoreWidth'(core));
      core_resp[core].w_ready = live && w_slice_ready && burst_valid
          && (burst.core == CoreWidth'(core));
      core_resp[core].r_valid = live && r_head_valid && (r_core == CoreWidth'(core));
      core_resp[core].r.id = r_head.id[CoreIdWidth-1:0];
      core_resp[core].r.data = r_head.data;
      core_resp[core].r.resp = r_head.resp;
      core_resp[core].r.last = r_head.last;
      core_resp[core].b_valid = live && b_head_valid && (b_core == CoreWidth'(core));
      core_resp[core].b.id = b_head.id[CoreIdWidth-1:0];
      core_resp[core].b.resp = b_head.resp;
    end
  end

  // ---------------------------------------------------------------------------
  // Counts per core
  // ---------------------------------------------------------------------------
  for (genvar core = 0; core < LinkCount; core++) begin : g_count
    logic ar_in;
    logic aw_in;
    logic w_out_beat;
    logic r_done;
    logic b_done;
    logic [OwedWidth-1:0] beats_in;

    assign ar_in = ar_take && (ar_pick == CoreWidth'(core));
    assign aw_in = aw_take && (aw_pick == CoreWidth'(core));
    assign w_out_beat = w_take && (burst.core == CoreWidth'(core));
    assign r_done = r_pop && r_head.last && (r_core == CoreWidth'(core));
    assign b_done = b_pop && (b_core == CoreWidth'(core));
    assign beats_in = aw_in ? OwedWidth'(core_req[core].aw.len) + 1'b1 : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_outstanding[core] <= '0;
        writes_outstanding[core] <= '0;
        beats_owed[core] <= '0;
      end else begin
        reads_outstanding[core] <= reads_outstanding[core] + ReadCountWidth'(ar_in)
            - ReadCountWidth'(r_done);
        writes_outstanding[core] <= writes_outstanding[core] + WriteCountWidth'(aw_in)
            - WriteCountWidth'(b_done);
        beats_owed[core] <= beats_owed[core] + beats_in - OwedWidth'(w_out_beat);
      end
    end

    assign core_outstanding[core] = (reads_outstanding[core] != '0)
        || (writes_outstanding[core] != '0) || (beats_owed[core] != '0);
    assign drain_hold[core] = core_in_reset[core] && core_outstanding[core];
  end

`ifndef SYNTHESIS
  initial assert (PortIdWidth == CoreIdWidth + CoreWidth);

  for (genvar core = 0; core < LinkCount; core++) begin : g_check
    logic r_done;
    logic b_done;
    logic w_out_beat;

    assign r_done = r_pop && r_head.last && (r_core == CoreWidth'(core));
    assign b_done = b_pop && (b_core == CoreWidth'(core));
    assign w_out_beat = w_take && (burst.core == CoreWidth'(core));

    no_read_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) r_done |-> reads_outstanding[core] != '0);
    no_write_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) b_done |-> writes_outstanding[core] != '0);
    no_beat_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) w_out_beat |-> beats_owed[core] != '0);
    no_r_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_in_reset[core] |-> !core_resp[core].r_valid);
    no_b_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_in_reset[core] |-> !core_resp[core].b_valid);
    no_request_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_in_reset[core] |-> !core_resp[core].ar_ready && !core_resp[core].aw_ready
        && !core_resp[core].w_ready);
    r_for_outstanding_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        r_head_valid && r_core == CoreWidth'(core) |-> reads_outstanding[core] != '0);
    b_for_outstanding_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_head_valid && b_core == CoreWidth'(core) |-> writes_outstanding[core] != '0);
    leaves_reset_drained :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        core_in_reset[core]
    ) |-> !core_outstanding[core]);
    drained_stays_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_in_reset[core] && !core_outstanding[core] |=> !core_outstanding[core]);
    w_only_from_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_req[core].w_valid && core_resp[core].w_ready
        |-> burst_valid && burst.core == CoreWidth'(core));
    core_last_matches_len :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_req[core].w_valid && core_resp[core].w_ready |-> core_req[core].w.last == w_last);
  end

  one_w_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {core_resp[1].w_ready, core_resp[0].w_ready}
  ));
  owed_beats_cover_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> beats_owed[burst.core] + OwedWidth'(w_beat) > OwedWidth'(burst.len));
  drain_beats_empty :
  assert property (@(posedge clk) disable iff (!rst_n) w_take && w_drain |-> w_staged.strb == '0);
  w_after_its_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_req.w_valid && port_resp.w_ready && w_out.last |-> addressed_bursts != '0);
  beat_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> w_beat <= burst.len);
  no_beat_without_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !burst_valid |-> w_beat == '0);

  // Reference of the merge, oldest item first
  typedef type (core_req[0].ar) core_ax_t;

  function automatic port_ax_t port_ax_of(logic [CoreWidth-1:0] core, core_ax_t ax);
    port_ax_t item;
    item = '0;
    item.id = PortIdWidth'({core, ax.id});
    item.addr = ax.addr;
    item.len = ax.len;
    item.size = ax.size;
    item.burst = ax.burst;
    item.lock = ax.lock;
    item.cache = ax.cache;
    item.prot = ax.prot;
    item.qos = ax.qos;
    item.region = ax.region;
    return item;
  endfunction

  logic [LinkCount-1:0] core_ar_in;
  logic [LinkCount-1:0] core_aw_in;
  logic [LinkCount-1:0] core_w_in;
  logic [CoreWidth-1:0] ar_in_core;
  logic [CoreWidth-1:0] aw_in_core;
  logic port_ar_out;
  logic port_aw_out;
  logic port_w_out;
  logic port_r_in;
  logic port_b_in;

  for (genvar core = 0; core < LinkCount; core++) begin : g_core_in
    assign core_ar_in[core] = core_req[core].ar_valid && core_resp[core].ar_ready;
    assign core_aw_in[core] = core_req[core].aw_valid && core_resp[core].aw_ready;
    assign core_w_in[core]  = core_req[core].w_valid && core_resp[core].w_ready;
  end

  always_comb begin
    ar_in_core = '0;
    aw_in_core = '0;
    for (int core = 0; core < LinkCount; core++) begin
      if (core_ar_in[core]) begin
        ar_in_core = CoreWidth'(core);
      end
      if (core_aw_in[core]) begin
        aw_in_core = CoreWidth'(core);
      end
    end
  end

  assign port_ar_out = port_req.ar_valid && port_resp.ar_ready;
  assign port_aw_out = port_req.aw_valid && port_resp.aw_ready;
  assign port_w_out  = port_req.w_valid && port_resp.w_ready;
  assign port_r_in   = port_resp.r_valid && port_req.r_ready;
  assign port_b_in   = port_resp.b_valid && port_req.b_ready;

  // Bursts in AW order, the head one taking beats from its core or, in its reset, empty beats
  port_ax_t [SliceDepth-1:0] expected_ar;
  port_ax_t [SliceDepth-1:0] expected_aw;
  port_w_t [SliceDepth-1:0] expected_w;
  port_r_t [SliceDepth-1:0] expected_r;
  port_b_t [SliceDepth-1:0] expected_b;
  burst_t [BurstQueueDepth-1:0] expected_bursts;
  logic [SliceCountWidth-1:0] expected_ar_count;
  logic [SliceCountWidth-1:0] expected_aw_count;
  logic [SliceCountWidth-1:0] expected_w_count;
  logic [SliceCountWidth-1:0] expected_r_count;
  logic [SliceCountWidth-1:0] expected_b_count;
  logic [BurstCountWidth-1:0] expected_burst_count;
  logic [AxiLenWidth-1:0] expected_beat;
  logic [AddressedWidth-1:0] expected_addressed;
  burst_t expected_burst;
  logic expected_burst_valid;
  logic expected_drain;
  logic expected_w_push;
  port_w_t expected_w_item;
  logic expected_burst_end;
  logic [CoreWidth-1:0] expected_r_core;
  logic [CoreWidth-1:0] expected_b_core;
  logic expected_r_pop;
  logic expected_b_pop;

  assign expected_burst = expected_bursts[0];
  assign expected_burst_valid = (expected_burst_count != '0);
  assign expected_drain = expected_burst_valid && core_in_reset[expected_burst.core]
      && (expected_w_count != SliceCountWidth'(SliceDepth));
  assign expected_w_push = (|core_w_in) || expected_drain;
  assign expected_burst_end = expected_w_push && expected_w_item.last;
  assign expected_r_core = expected_r[0].id[CoreBit];
  assign expected_b_core = expected_b[0].id[CoreBit];
  assign expected_r_pop = (expected_r_count != '0)
      && (core_in_reset[expected_r_core] || core_req[expected_r_core].r_ready);
  assign expected_b_pop = (expected_b_count != '0)
      && (core_in_reset[expected_b_core] || core_req[expected_b_core].b_ready);

  always_comb begin
    expected_w_item = '0;
    if (!expected_drain) begin
      expected_w_item.data = core_req[expected_burst.core].w.data;
      expected_w_item.strb = core_req[expected_burst.core].w.strb;
    end
    expected_w_item.last = (expected_beat == expected_burst.len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_ar_count <= '0;
      expected_aw_count <= '0;
      expected_w_count <= '0;
      expected_r_count <= '0;
      expected_b_count <= '0;
      expected_burst_count <= '0;
      expected_beat <= '0;
      expected_addressed <= '0;
    end else begin
      expected_ar_count <= expected_ar_count + SliceCountWidth'(|core_ar_in)
          - SliceCountWidth'(port_ar_out);
      expected_aw_count <= expected_aw_count + SliceCountWidth'(|core_aw_in)
          - SliceCountWidth'(port_aw_out);
      expected_w_count <= expected_w_count + SliceCountWidth'(expected_w_push)
          - SliceCountWidth'(port_w_out);
      expected_r_count <= expected_r_count + SliceCountWidth'(port_r_in)
          - SliceCountWidth'(expected_r_pop);
      expected_b_count <= expected_b_count + SliceCountWidth'(port_b_in)
          - SliceCountWidth'(expected_b_pop);
      expected_burst_count <= expected_burst_count + BurstCountWidth'(|core_aw_in)
          - BurstCountWidth'(expected_burst_end);
      if (expected_w_push) begin
        expected_beat <= expected_w_item.last ? '0 : expected_beat + 1'b1;
      end
      expected_addressed <= expected_addressed + AddressedWidth'(port_aw_out)
          - AddressedWidth'(port_w_out && port_req.w.last);
    end
  end

  // A push in the cycle of a pop lands one place lower, over the shifted item
  always_ff @(posedge clk) begin
    if (port_ar_out) begin
      expected_ar[0] <= expected_ar[1];
    end
    if (|core_ar_in) begin
      expected_ar[expected_ar_count-SliceCountWidth'(port_ar_out)] <=
          port_ax_of(ar_in_core, core_req[ar_in_core].ar);
    end

    if (port_aw_out) begin
      expected_aw[0] <= expected_aw[1];
    end
    if (|core_aw_in) begin
      expected_aw[expected_aw_count-SliceCountWidth'(port_aw_out)] <=
          port_ax_of(aw_in_core, core_req[aw_in_core].aw);
    end

    if (expected_burst_end) begin
      for (int index = 0; index + 1 < BurstQueueDepth; index++) begin
        expected_bursts[index] <= expected_bursts[index+1];
      end
    end
    if (|core_aw_in) begin
      expected_bursts[expected_burst_count-BurstCountWidth'(expected_burst_end)] <= '{
          core: aw_in_core,
          len: core_req[aw_in_core].aw.len
      };
    end

    if (port_w_out) begin
      expected_w[0] <= expected_w[1];
    end
    if (expected_w_push) begin
      expected_w[expected_w_count-SliceCountWidth'(port_w_out)] <= expected_w_item;
    end

    if (expected_r_pop) begin
      expected_r[0] <= expected_r[1];
    end
    if (port_r_in) begin
      expected_r[expected_r_count-SliceCountWidth'(expected_r_pop)] <= port_resp.r;
    end

    if (expected_b_pop) begin
      expected_b[0] <= expected_b[1];
    end
    if (port_b_in) begin
      expected_b[expected_b_count-SliceCountWidth'(expected_b_pop)] <= port_resp.b;
    end
  end

  one_ar_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(core_ar_in));
  one_aw_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(core_aw_in));
  ar_taken_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      |core_ar_in |-> expected_ar_count < SliceCountWidth'(SliceDepth));
  aw_taken_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      |core_aw_in |-> expected_aw_count < SliceCountWidth'(SliceDepth)
      && expected_burst_count < BurstCountWidth'(BurstQueueDepth));
  ar_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_req.ar_valid == (expected_ar_count != '0)
      && (!port_req.ar_valid || port_req.ar == expected_ar[0]));
  aw_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_req.aw_valid == (expected_aw_count != '0)
      && (!port_req.aw_valid || port_req.aw == expected_aw[0]));
  w_taken_for_head_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      |core_w_in |-> expected_burst_valid && core_w_in == LinkCount'(1) << expected_burst.core
      && !core_in_reset[expected_burst.core]
      && expected_w_count < SliceCountWidth'(SliceDepth));
  w_taken_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      expected_burst_valid && !core_in_reset[expected_burst.core]
      && core_req[expected_burst.core].w_valid
      && expected_w_count < SliceCountWidth'(SliceDepth)
      |-> core_w_in[expected_burst.core]);
  w_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_req.w_valid == (expected_w_count != '0 && expected_addressed != '0)
      && (!port_req.w_valid || port_req.w == expected_w[0]));
  port_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      port_resp.r_valid && !port_req.r_ready
  ) |-> port_resp.r_valid && port_resp.r == $past(
      port_resp.r
  ));
  port_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      port_resp.b_valid && !port_req.b_ready
  ) |-> port_resp.b_valid && port_resp.b == $past(
      port_resp.b
  ));
  r_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_req.r_ready == (expected_r_count != SliceCountWidth'(SliceDepth)));
  b_ready_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_req.b_ready == (expected_b_count != SliceCountWidth'(SliceDepth)));

  for (genvar core = 0; core < LinkCount; core++) begin : g_reference
    logic r_here;
    logic b_here;
    logic [ReadCountWidth:0] reads_open;
    logic [WriteCountWidth:0] writes_open;
    logic [OwedWidth-1:0] beats_open;
    logic open;
    logic drain_hold_before;

    assign r_here = (expected_r_count != '0) && (expected_r_core == CoreWidth'(core))
        && !core_in_reset[core];
    assign b_here = (expected_b_count != '0) && (expected_b_core == CoreWidth'(core))
        && !core_in_reset[core];
    assign open = (reads_open != '0) || (writes_open != '0) || (beats_open != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_open <= '0;
        writes_open <= '0;
        beats_open <= '0;
        drain_hold_before <= 1'b0;
      end else begin
        reads_open <= reads_open + (ReadCountWidth + 1)'(core_ar_in[core])
            - (ReadCountWidth + 1)'(expected_r_pop && expected_r[0].last
            && expected_r_core == CoreWidth'(core));
        writes_open <= writes_open + (WriteCountWidth + 1)'(core_aw_in[core])
            - (WriteCountWidth + 1)'(expected_b_pop && expected_b_core == CoreWidth'(core));
        beats_open <= beats_open
            + (core_aw_in[core] ? OwedWidth'(core_req[core].aw.len) + 1'b1 : '0)
            - OwedWidth'(expected_w_push && expected_burst.core == CoreWidth'(core));
        drain_hold_before <= drain_hold[core];
      end
    end

    r_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_resp[core].r_valid == r_here
        && (!r_here || core_resp[core].r.id == expected_r[0].id[CoreIdWidth-1:0]
        && core_resp[core].r.data == expected_r[0].data
        && core_resp[core].r.resp == expected_r[0].resp
        && core_resp[core].r.last == expected_r[0].last));
    b_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        core_resp[core].b_valid == b_here
        && (!b_here || core_resp[core].b.id == expected_b[0].id[CoreIdWidth-1:0]
        && core_resp[core].b.resp == expected_b[0].resp));
    outstanding_counted :
    assert property (@(posedge clk) disable iff (!rst_n) core_outstanding[core] == open);
    drain_hold_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_hold[core] == (core_in_reset[core] && open));
    core_ar_held :
    assert property (@(posedge clk) disable iff (!rst_n) !core_in_reset[core] && $past(
        core_req[core].ar_valid && !core_resp[core].ar_ready && !core_in_reset[core]
    ) |-> core_req[core].ar_valid && core_req[core].ar == $past(
        core_req[core].ar
    ));
    core_aw_held :
    assert property (@(posedge clk) disable iff (!rst_n) !core_in_reset[core] && $past(
        core_req[core].aw_valid && !core_resp[core].aw_ready && !core_in_reset[core]
    ) |-> core_req[core].aw_valid && core_req[core].aw == $past(
        core_req[core].aw
    ));
    core_w_held :
    assert property (@(posedge clk) disable iff (!rst_n) !core_in_reset[core] && $past(
        core_req[core].w_valid && !core_resp[core].w_ready && !core_in_reset[core]
    ) |-> core_req[core].w_valid && core_req[core].w == $past(
        core_req[core].w
    ));
    reset_released_after_drain :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        core_in_reset[core]
    ) |-> !drain_hold_before);
  end
`endif

endmodule
