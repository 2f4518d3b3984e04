// Proof harness of the DMA master merge with one-bit core IDs and bursts of one to four beats
module ikr_dma_merge_formal
  import ikr_pkg::*;
#(
    parameter  int unsigned Reads  = 2,
    parameter  int unsigned Writes = 2,
    // Free bits of an AX (ID, address, LEN and SIZE), and the packed W, R and B
    localparam int unsigned AxBits = 6,
    localparam int unsigned WBits  = 3,
    localparam int unsigned RBits  = 5,
    localparam int unsigned BBits  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [LinkCount-1:0] core_in_reset,
    input logic [LinkCount-1:0] core_ar_valid,
    input logic [LinkCount-1:0] core_aw_valid,
    input logic [LinkCount-1:0] core_w_valid,
    input logic [LinkCount-1:0] core_r_ready,
    input logic [LinkCount-1:0] core_b_ready,
    input logic [LinkCount-1:0][AxBits-1:0] core_ar_fields,
    input logic [LinkCount-1:0][AxBits-1:0] core_aw_fields,
    input logic [LinkCount-1:0][WBits-1:0] core_w_fields,
    input logic port_ar_ready,
    input logic port_aw_ready,
    input logic port_w_ready,
    input logic port_r_valid,
    input logic [RBits-1:0] port_r_fields,
    input logic port_b_valid,
    input logic [BBits-1:0] port_b_fields
);

  localparam int unsigned CoreIdWidth = 1;
  localparam int unsigned PortIdWidth = CoreIdWidth + 1;
  localparam int unsigned PortIds = 1 << PortIdWidth;
  localparam int unsigned LenWidth = 2;
  localparam int unsigned DataWidth = 1;
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned SliceDepth = 2;
  localparam int unsigned CountWidth = 4;
  localparam int unsigned OwedWidth = 5;

  // Small AXI types
  typedef struct packed {
    logic [CoreIdWidth-1:0] id;
    logic [1:0]             addr;
    logic [LenWidth-1:0]    len;
    logic                   size;
    logic                   burst;
    logic                   lock;
    logic                   cache;
    logic                   prot;
    logic                   qos;
    logic                   region;
  } core_ax_t;

  typedef struct packed {
    logic [PortIdWidth-1:0] id;
    logic [1:0]             addr;
    logic [LenWidth-1:0]    len;
    logic                   size;
    logic                   burst;
    logic                   lock;
    logic                   cache;
    logic                   prot;
    logic                   qos;
    logic                   region;
  } port_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 strb;
    logic                 last;
  } w_t;

  typedef struct packed {
    logic [CoreIdWidth-1:0] id;
    logic [DataWidth-1:0]   data;
    logic                   resp;
    logic                   last;
  } core_r_t;

  typedef struct packed {
    logic [PortIdWidth-1:0] id;
    logic [DataWidth-1:0]   data;
    logic                   resp;
    logic                   last;
  } port_r_t;

  typedef struct packed {
    logic [CoreIdWidth-1:0] id;
    logic [1:0]             resp;
  } core_b_t;

  typedef struct packed {
    logic [PortIdWidth-1:0] id;
    logic [1:0]             resp;
  } port_b_t;

  typedef struct packed {
    core_ax_t aw;
    logic     aw_valid;
    w_t       w;
    logic     w_valid;
    logic     b_ready;
    core_ax_t ar;
    logic     ar_valid;
    logic     r_ready;
  } core_req_t;

  typedef struct packed {
    logic    aw_ready;
    logic    w_ready;
    core_b_t b;
    logic    b_valid;
    logic    ar_ready;
    core_r_t r;
    logic    r_valid;
  } core_resp_t;

  typedef struct packed {
    port_ax_t aw;
    logic     aw_valid;
    w_t       w;
    logic     w_valid;
    logic     b_ready;
    port_ax_t ar;
    logic     ar_valid;
    logic     r_ready;
  } port_req_t;

  typedef struct packed {
    logic    aw_ready;
    logic    w_ready;
    port_b_t b;
    logic    b_valid;
    logic    ar_ready;
    port_r_t r;
    logic    r_valid;
  } port_resp_t;

  typedef struct packed {
    logic                core;
    logic [LenWidth-1:0] len;
  } burst_t;

  function automatic ikr_cfg_t small_cfg();
    ikr_cfg_t cfg;
    cfg = IkrDefaultCfg;
    cfg.dma_reads = Reads;
    cfg.dma_writes = Writes;
    return cfg;
  endfunction

  localparam ikr_cfg_t Cfg = small_cfg();

  // The side fields carry the address bits, so that a field taken from the wrong place shows
  function automatic core_ax_t core_ax(logic [AxBits-1:0] fields);
    core_ax_t ax;
    ax.id = fields[5];
    ax.addr = fields[4:3];
    ax.len = fields[2:1];
    ax.size = fields[0];
    ax.burst = fields[3];
    ax.lock = fields[4];
    ax.cache = !fields[0];
    ax.prot = !fields[3];
    ax.qos = !fields[4];
    ax.region = fields[3] ^ fields[4];
    return ax;
  endfunction

  function automatic port_ax_t port_ax(logic core, core_ax_t ax);
    port_ax_t out;
    out.id = {core, ax.id};
    out.addr = ax.addr;
    out.len = ax.len;
    out.size = ax.size;
    out.burst = ax.burst;
    out.lock = ax.lock;
    out.cache = ax.cache;
    out.prot = ax.prot;
    out.qos = ax.qos;
    out.region = ax.region;
    return out;
  endfunction

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // Merge
  core_req_t [LinkCount-1:0] core_req;
  core_resp_t [LinkCount-1:0] core_resp;
  logic [LinkCount-1:0] drain_hold;
  logic [LinkCount-1:0] core_outstanding;
  port_req_t port_req;
  port_resp_t port_resp;

  for (genvar core = 0; core < LinkCount; core++) begin : g_core_req
    always_comb begin
      core_req[core] = '0;
      core_req[core].ar_valid = core_ar_valid[core];
      core_req[core].ar = core_ax(core_ar_fields[core]);
      core_req[core].aw_valid = core_aw_valid[core];
      core_req[core].aw = core_ax(core_aw_fields[core]);
      core_req[core].w_valid = core_w_valid[core];
      core_req[core].w = core_w_fields[core];
      core_req[core].r_ready = core_r_ready[core];
      core_req[core].b_ready = core_b_ready[core];
    end
  end

  always_comb begin
    port_resp = '0;
    port_resp.ar_ready = port_ar_ready;
    port_resp.aw_ready = port_aw_ready;
    port_resp.w_ready = port_w_ready;
    port_resp.r_valid = port_r_valid;
    port_resp.r = port_r_fields;
    port_resp.b_valid = port_b_valid;
    port_resp.b = port_b_fields;
  end

  ikr_dma_merge #(
      .Cfg        (Cfg),
      .core_req_t (core_req_t),
      .core_resp_t(core_resp_t),
      .port_req_t (port_req_t),
      .port_resp_t(port_resp_t)
  ) u_merge (
      .clk             (clk),
      .rst_n           (rst_n),
      .core_req        (core_req),
      .core_resp       (core_resp),
      .core_in_reset   (core_in_reset),
      .drain_hold      (drain_hold),
      .core_outstanding(core_outstanding),
      .port_req        (port_req),
      .port_resp       (port_resp)
  );

  // Handshakes
  logic [LinkCount-1:0] ar_in;
  logic [LinkCount-1:0] aw_in;
  logic [LinkCount-1:0] w_in;
  logic ar_out;
  logic aw_out;
  logic w_out;
  logic r_in;
  logic b_in;

  for (genvar core = 0; core < LinkCount; core++) begin : g_handshake
    assign ar_in[core] = core_req[core].ar_valid && core_resp[core].ar_ready;
    assign aw_in[core] = core_req[core].aw_valid && core_resp[core].aw_ready;
    assign w_in[core]  = core_req[core].w_valid && core_resp[core].w_ready;
  end

  assign ar_out = port_req.ar_valid && port_resp.ar_ready;
  assign aw_out = port_req.aw_valid && port_resp.aw_ready;
  assign w_out  = port_req.w_valid && port_resp.w_ready;
  assign r_in   = port_resp.r_valid && port_req.r_ready;
  assign b_in   = port_resp.b_valid && port_req.b_ready;

  // Previous cycle, for the hold rules
  logic [LinkCount-1:0] in_reset_before;
  logic [LinkCount-1:0] drain_hold_before;
  logic [LinkCount-1:0] ar_waiting;
  logic [LinkCount-1:0] aw_waiting;
  logic [LinkCount-1:0] w_waiting;
  logic [LinkCount-1:0][AxBits-1:0] ar_fields_before;
  logic [LinkCount-1:0][AxBits-1:0] aw_fields_before;
  logic [LinkCount-1:0][WBits-1:0] w_fields_before;
  logic r_waiting;
  logic b_waiting;
  logic [RBits-1:0] r_fields_before;
  logic [BBits-1:0] b_fields_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reset_before <= '1;
      drain_hold_before <= '0;
      ar_waiting <= '0;
      aw_waiting <= '0;
      w_waiting <= '0;
      r_waiting <= 1'b0;
      b_waiting <= 1'b0;
    end else begin
      in_reset_before <= core_in_reset;
      drain_hold_before <= drain_hold;
      ar_waiting <= core_ar_valid & ~ar_in & ~core_in_reset;
      aw_waiting <= core_aw_valid & ~aw_in & ~core_in_reset;
      w_waiting <= core_w_valid & ~w_in & ~core_in_reset;
      r_waiting <= port_r_valid && !r_in;
      b_waiting <= port_b_valid && !b_in;
    end
  end

  always_ff @(posedge clk) begin
    ar_fields_before <= core_ar_fields;
    aw_fields_before <= core_aw_fields;
    w_fields_before  <= core_w_fields;
    r_fields_before  <= port_r_fields;
    b_fields_before  <= port_b_fields;
  end

  // Requests the port has taken and not answered, by port ID
  logic [PortIds-1:0][CountWidth-1:0] port_reads;
  logic [PortIds-1:0][CountWidth-1:0] port_writes;

  for (genvar id = 0; id < PortIds; id++) begin : g_port_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_reads[id]  <= '0;
        port_writes[id] <= '0;
      end else begin
        port_reads[id] <= port_reads[id]
            + CountWidth'(ar_out && (port_req.ar.id == PortIdWidth'(id)))
            - CountWidth'(r_in && port_resp.r.last && (port_resp.r.id == PortIdWidth'(id)));
        port_writes[id] <= port_writes[id]
            + CountWidth'(aw_out && (port_req.aw.id == PortIdWidth'(id)))
            - CountWidth'(b_in && (port_resp.b.id == PortIdWidth'(id)));
      end
    end
  end

  // Cores and fabric
  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int core = 0; core < LinkCount; core++) begin
        if (in_reset_before[core] && !core_in_reset[core]) begin
          assume (!drain_hold_before[core]);
        end
        if (ar_waiting[core] && !core_in_reset[core]) begin
          assume (core_ar_valid[core] && (core_ar_fields[core] == ar_fields_before[core]));
        end
        if (aw_waiting[core] && !core_in_reset[core]) begin
          assume (core_aw_valid[core] && (core_aw_fields[core] == aw_fields_before[core]));
        end
        if (w_waiting[core] && !core_in_reset[core]) begin
          assume (core_w_valid[core] && (core_w_fields[core] == w_fields_before[core]));
        end
      end
      if (r_waiting) begin
        assume (port_r_valid && (port_r_fields == r_fields_before));
      end
      if (b_waiting) begin
        assume (port_b_valid && (port_b_fields == b_fields_before));
      end
      if (port_r_valid) begin
        assume (port_reads[port_resp.r.id] != '0);
      end
      if (port_b_valid) begin
        assume (port_writes[port_resp.b.id] != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference of the merge
  // ---------------------------------------------------------------------------
  logic ar_push;
  port_ax_t ar_push_item;
  logic [1:0] ar_count;
  port_ax_t [SliceDepth-1:0] ar_items;
  logic aw_push;
  port_ax_t aw_push_item;
  logic [1:0] aw_count;
  port_ax_t [SliceDepth-1:0] aw_items;

  always_comb begin
    ar_push = |ar_in;
    ar_push_item = port_ax(ar_in[1], core_req[ar_in[1]].ar);
    aw_push = |aw_in;
    aw_push_item = port_ax(aw_in[1], core_req[aw_in[1]].aw);
  end

  ikr_dma_merge_queue #(
      .item_t(port_ax_t),
      .Depth (SliceDepth)
  ) u_ar_reference (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_push),
      .push_item(ar_push_item),
      .pop      (ar_out),
      .count    (ar_count),
      .items    (ar_items)
  );

  ikr_dma_merge_queue #(
      .item_t(port_ax_t),
      .Depth (SliceDepth)
  ) u_aw_reference (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_push),
      .push_item(aw_push_item),
      .pop      (aw_out),
      .count    (aw_count),
      .items    (aw_items)
  );

  // Bursts in AW order, the head one taking beats from its core or, in its reset, empty beats
  logic [2:0] burst_count;
  burst_t [BurstDepth-1:0] bursts;
  logic burst_valid;
  burst_t burst;
  logic [LenWidth-1:0] beat;
  logic drain;
  logic w_push;
  w_t w_push_item;
  logic burst_end;
  burst_t burst_in;
  logic [1:0] w_count;
  w_t [SliceDepth-1:0] w_items;

  assign burst_valid = (burst_count != '0);
  assign burst = bursts[0];
  assign drain = burst_valid && core_in_reset[burst.core] && (w_count != 2'(SliceDepth));
  assign w_push = (|w_in) || drain;

  always_comb begin
    w_push_item = '0;
    if (!drain) begin
      w_push_item.data = core_req[burst.core].w.data;
      w_push_item.strb = core_req[burst.core].w.strb;
    end
    w_push_item.last = (beat == burst.len);
  end

  assign burst_end = w_push && w_push_item.last;
  assign burst_in  = '{core: aw_in[1], len: core_req[aw_in[1]].aw.len};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (w_push) begin
      beat <= w_push_item.last ? '0 : beat + 1'b1;
    end
  end

  ikr_dma_merge_queue #(
      .item_t(burst_t),
      .Depth (BurstDepth)
  ) u_burst_reference (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_push),
      .push_item(burst_in),
      .pop      (burst_end),
      .count    (burst_count),
      .items    (bursts)
  );

  ikr_dma_merge_queue #(
      .item_t(w_t),
      .Depth (SliceDepth)
  ) u_w_reference (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (w_push),
      .push_item(w_push_item),
      .pop      (w_out),
      .count    (w_count),
      .items    (w_items)
  );

  // Bursts whose AW the port has taken and whose WLAST it has not
  logic [CountWidth-1:0] addressed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addressed <= '0;
    end else begin
      addressed <= addressed + CountWidth'(aw_out) - CountWidth'(w_out && port_req.w.last);
    end
  end

  // R and B in arrival order, each returned to its core or dropped in the core's reset
  logic [1:0] r_count;
  port_r_t [SliceDepth-1:0] r_items;
  logic r_core;
  logic r_pop;
  logic [1:0] b_count;
  port_b_t [SliceDepth-1:0] b_items;
  logic b_core;
  logic b_pop;

  assign r_core = r_items[0].id[CoreIdWidth];
  assign r_pop  = (r_count != '0) && (core_in_reset[r_core] || core_req[r_core].r_ready);
  assign b_core = b_items[0].id[CoreIdWidth];
  assign b_pop  = (b_count != '0) && (core_in_reset[b_core] || core_req[b_core].b_ready);

  ikr_dma_merge_queue #(
      .item_t(port_r_t),
      .Depth (SliceDepth)
  ) u_r_reference (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (r_in),
      .push_item(port_resp.r),
      .pop      (r_pop),
      .count    (r_count),
      .items    (r_items)
  );

  ikr_dma_merge_queue #(
      .item_t(port_b_t),
      .Depth (SliceDepth)
  ) u_b_reference (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (b_in),
      .push_item(port_resp.b),
      .pop      (b_pop),
      .count    (b_count),
      .items    (b_items)
  );

  // What each core has outstanding
  logic [LinkCount-1:0][CountWidth-1:0] reads_open;
  logic [LinkCount-1:0][CountWidth-1:0] writes_open;
  logic [LinkCount-1:0][OwedWidth-1:0] beats_open;
  logic [LinkCount-1:0] open;

  always_comb begin
    for (int core = 0; core < LinkCount; core++) begin
      beats_open[core] = '0;
      for (int index = 0; index < BurstDepth; index++) begin
        if ((3'(index) < burst_count) && (bursts[index].core == 1'(core))) begin
          beats_open[core] += OwedWidth'(bursts[index].len) + 1'b1;
        end
      end
      if (burst_valid && (burst.core == 1'(core))) begin
        beats_open[core] -= OwedWidth'(beat);
      end
      open[core] = (reads_open[core] != '0) || (writes_open[core] != '0)
          || (beats_open[core] != '0);
    end
  end

  for (genvar core = 0; core < LinkCount; core++) begin : g_open
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_open[core]  <= '0;
        writes_open[core] <= '0;
      end else begin
        reads_open[core] <= reads_open[core] + CountWidth'(ar_in[core])
            - CountWidth'(r_pop && r_items[0].last && (r_core == 1'(core)));
        writes_open[core] <= writes_open[core] + CountWidth'(aw_in[core])
            - CountWidth'(b_pop && (b_core == 1'(core)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  one_ar_taken :
  assert property (@(posedge clk) !rst_n || !(ar_in[0] && ar_in[1]));
  one_aw_taken :
  assert property (@(posedge clk) !rst_n || !(aw_in[0] && aw_in[1]));
  ar_taken_with_room :
  assert property (@(posedge clk) !rst_n || !ar_push || (ar_count != 2'(SliceDepth)));
  aw_taken_with_room :
  assert property (@(posedge clk) !rst_n || !aw_push
      || ((aw_count != 2'(SliceDepth)) && (burst_count != 3'(BurstDepth))));
  ar_forwarded :
  assert property (@(posedge clk) !rst_n || ((port_req.ar_valid == (ar_count != '0))
      && (!port_req.ar_valid || (port_req.ar == ar_items[0]))));
  aw_forwarded :
  assert property (@(posedge clk) !rst_n || ((port_req.aw_valid == (aw_count != '0))
      && (!port_req.aw_valid || (port_req.aw == aw_items[0]))));

  w_taken_for_head_burst :
  assert property (@(posedge clk) !rst_n || (!w_in[0] && !w_in[1])
      || (burst_valid && w_in[burst.core] && !w_in[!burst.core] && !core_in_reset[burst.core]
      && (w_count != 2'(SliceDepth))));
  w_taken_when_offered :
  assert property (@(posedge clk) !rst_n || !burst_valid || core_in_reset[burst.core]
      || !core_req[burst.core].w_valid || (w_count == 2'(SliceDepth)) || w_in[burst.core]);
  w_forwarded :
  assert property (@(posedge clk) !rst_n
      || ((port_req.w_valid == ((w_count != '0) && (addressed != '0)))
      && (!port_req.w_valid || (port_req.w == w_items[0]))));

  r_ready_with_room :
  assert property (@(posedge clk) !rst_n || (port_req.r_ready == (r_count != 2'(SliceDepth))));
  b_ready_with_room :
  assert property (@(posedge clk) !rst_n || (port_req.b_ready == (b_count != 2'(SliceDepth))));

  for (genvar core = 0; core < LinkCount; core++) begin : g_core_check
    logic r_here;
    logic b_here;

    assign r_here = (r_count != '0) && (r_core == 1'(core)) && !core_in_reset[core];
    assign b_here = (b_count != '0) && (b_core == 1'(core)) && !core_in_reset[core];

    no_request_in_reset :
    assert property (@(posedge clk) !rst_n || !core_in_reset[core]
        || (!core_resp[core].ar_ready && !core_resp[core].aw_ready && !core_resp[core].w_ready));
    r_returned :
    assert property (@(posedge clk) !rst_n || ((core_resp[core].r_valid == r_here)
        && (!r_here || (core_resp[core].r == {r_items[0].id[CoreIdWidth-1:0],
        r_items[0].data, r_items[0].resp, r_items[0].last}))));
    b_returned :
    assert property (@(posedge clk) !rst_n || ((core_resp[core].b_valid == b_here)
        && (!b_here || (core_resp[core].b == {b_items[0].id[CoreIdWidth-1:0], b_items[0].resp}))));
    outstanding_counted :
    assert property (@(posedge clk) !rst_n || (core_outstanding[core] == open[core]));
    drain_hold_rule :
    assert property (@(posedge clk) !rst_n
        || (drain_hold[core] == (core_in_reset[core] && open[core])));
    leaves_reset_drained :
    assert property (@(posedge clk) !rst_n || !in_reset_before[core] || core_in_reset[core]
        || !open[core]);
  end

  // Induction helpers: the merge's queues and counts hold what the reference holds
  typedef logic [AxiLenWidth:0] merge_burst_t;

  function automatic merge_burst_t merge_burst(burst_t entry);
    return {entry.core, AxiLenWidth'(entry.len)};
  endfunction

  logic ar_slice_matches;
  logic aw_slice_matches;
  logic w_slice_matches;
  logic r_slice_matches;
  logic b_slice_matches;
  logic burst_queue_matches;
  logic counts_match;
  logic [LinkCount-1:0][CountWidth+1:0] reads_placed;
  logic [LinkCount-1:0][CountWidth+1:0] writes_placed;
  logic [CountWidth-1:0] lasts_waiting;

  always_comb begin
    ar_slice_matches = (ar_count <= 2'd2) && (u_merge.u_ar_slice.count == ar_count)
        && (u_merge.u_ar_slice.head_valid == (ar_count != '0))
        && (u_merge.u_ar_slice.read_pointer == '0) && (u_merge.u_ar_slice.write_pointer == '0)
        && ((ar_count == '0) || (u_merge.u_ar_slice.head == ar_items[0]))
        && ((ar_count != 2'd2) || (u_merge.u_ar_slice.storage[0] == ar_items[1]));
    aw_slice_matches = (aw_count <= 2'd2) && (u_merge.u_aw_slice.count == aw_count)
        && (u_merge.u_aw_slice.head_valid == (aw_count != '0))
        && (u_merge.u_aw_slice.read_pointer == '0) && (u_merge.u_aw_slice.write_pointer == '0)
        && ((aw_count == '0) || (u_merge.u_aw_slice.head == aw_items[0]))
        && ((aw_count != 2'd2) || (u_merge.u_aw_slice.storage[0] == aw_items[1]));
    w_slice_matches = (w_count <= 2'd2) && (u_merge.u_w_slice.count == w_count)
        && (u_merge.u_w_slice.head_valid == (w_count != '0))
        && (u_merge.u_w_slice.read_pointer == '0) && (u_merge.u_w_slice.write_pointer == '0)
        && ((w_count == '0) || (u_merge.u_w_slice.head == w_items[0]))
        && ((w_count != 2'd2) || (u_merge.u_w_slice.storage[0] == w_items[1]));
    r_slice_matches = (r_count <= 2'd2) && (u_merge.u_r_slice.count == r_count)
        && (u_merge.u_r_slice.head_valid == (r_count != '0))
        && (u_merge.u_r_slice.read_pointer == '0) && (u_merge.u_r_slice.write_pointer == '0)
        && ((r_count == '0) || (u_merge.u_r_slice.head == r_items[0]))
        && ((r_count != 2'd2) || (u_merge.u_r_slice.storage[0] == r_items[1]));
    b_slice_matches = (b_count <= 2'd2) && (u_merge.u_b_slice.count == b_count)
        && (u_merge.u_b_slice.head_valid == (b_count != '0))
        && (u_merge.u_b_slice.read_pointer == '0) && (u_merge.u_b_slice.write_pointer == '0)
        && ((b_count == '0) || (u_merge.u_b_slice.head == b_items[0]))
        && ((b_count != 2'd2) || (u_merge.u_b_slice.storage[0] == b_items[1]));

    // Items behind the head sit in storage from the read pointer on, with wrap
    burst_queue_matches = (burst_count <= 3'd4) && (u_merge.u_bursts.count == burst_count)
        && (u_merge.u_bursts.head_valid == burst_valid)
        && (u_merge.u_bursts.read_pointer < 2'd3) && (u_merge.u_bursts.write_pointer < 2'd3)
        && (!burst_valid || (u_merge.u_bursts.head == merge_burst(bursts[0]))) && (
        u_merge.w_beat == AxiLenWidth'(beat)) && (burst_valid ? (beat <= burst.len) : (beat == '0));
    if (burst_count <= 3'd1) begin
      burst_queue_matches &= (u_merge.u_bursts.write_pointer == u_merge.u_bursts.read_pointer);
    end else begin
      burst_queue_matches &= (u_merge.u_bursts.write_pointer
          == 2'((3'(u_merge.u_bursts.read_pointer) + burst_count - 3'd1) % 3'd3));
    end
    for (int index = 1; index < BurstDepth; index++) begin
      if (3'(index) < burst_count) begin
        burst_queue_matches &= (u_merge.u_bursts.storage[
            (32'(u_merge.u_bursts.read_pointer) + index - 1) % 3] == merge_burst(bursts[index]));
      end
    end

    // Every open request of a core is in the AR or AW slice, at the port, or in the R or B slice
    lasts_waiting = '0;
    for (int index = 0; index < SliceDepth; index++) begin
      lasts_waiting += CountWidth'((2'(index) < w_count) && w_items[index].last);
    end
    counts_match = (u_merge.addressed_bursts == 4'(addressed))
        && (addressed + CountWidth'(aw_count) == CountWidth'(burst_count) + lasts_waiting);
    for (int core = 0; core < LinkCount; core++) begin
      reads_placed[core]  = (CountWidth + 2)'(port_reads[2*core]) + port_reads[2*core+1];
      writes_placed[core] = (CountWidth + 2)'(port_writes[2*core]) + port_writes[2*core+1];
      for (int index = 0; index < SliceDepth; index++) begin
        reads_placed[core] += (CountWidth + 2)'((2'(index) < ar_count)
            && (ar_items[index].id[CoreIdWidth] == 1'(core)));
        reads_placed[core] += (CountWidth + 2)'((2'(index) < r_count)
            && (r_items[index].id[CoreIdWidth] == 1'(core)) && r_items[index].last);
        writes_placed[core] += (CountWidth + 2)'((2'(index) < aw_count)
            && (aw_items[index].id[CoreIdWidth] == 1'(core)));
        writes_placed[core] += (CountWidth + 2)'((2'(index) < b_count)
            && (b_items[index].id[CoreIdWidth] == 1'(core)));
      end
      counts_match &= (reads_placed[core] == (CountWidth + 2)'(reads_open[core]))
          && (writes_placed[core] == (CountWidth + 2)'(writes_open[core]))
          && (reads_open[core] <= CountWidth'(7)) && (writes_open[core] <= CountWidth'(7))
          && (CountWidth'(u_merge.reads_outstanding[core]) == reads_open[core])
          && (CountWidth'(u_merge.writes_outstanding[core]) == writes_open[core])
          && (u_merge.beats_owed[core] == 11'(beats_open[core]));
    end
  end

  ar_slice_matches_reference :
  assert property (@(posedge clk) !rst_n || ar_slice_matches);
  aw_slice_matches_reference :
  assert property (@(posedge clk) !rst_n || aw_slice_matches);
  w_slice_matches_reference :
  assert property (@(posedge clk) !rst_n || w_slice_matches);
  r_slice_matches_reference :
  assert property (@(posedge clk) !rst_n || r_slice_matches);
  b_slice_matches_reference :
  assert property (@(posedge clk) !rst_n || b_slice_matches);
  burst_queue_matches_reference :
  assert property (@(posedge clk) !rst_n || burst_queue_matches);
  counts_match_reference :
  assert property (@(posedge clk) !rst_n || counts_match);

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------
  logic [LinkCount-1:0] drained_in_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_in_reset <= '0;
    end else begin
      for (int core = 0; core < LinkCount; core++) begin
        if (!core_in_reset[core]) begin
          drained_in_reset[core] <= 1'b0;
        end else if (drain && (burst.core == 1'(core)) && (beat != '0)) begin
          drained_in_reset[core] <= 1'b1;
        end
      end
    end
  end

  drain_mid_burst :
  cover property (@(posedge clk) rst_n && drain && (beat != '0) && (burst.len == 2'd3));
  left_reset_after_drain :
  cover property (@(posedge clk) rst_n && in_reset_before[1] && !core_in_reset[1]
      && drained_in_reset[1]);
  r_dropped_in_reset :
  cover property (@(posedge clk) rst_n && r_pop && core_in_reset[r_core] && r_items[0].last);
  b_dropped_in_reset :
  cover property (@(posedge clk) rst_n && b_pop && core_in_reset[b_core]);
  bursts_of_both_cores :
  cover property (@(posedge clk) rst_n && (burst_count == 3'(BurstDepth)) && bursts[0].core
      && !bursts[1].core);
  sibling_beat_while_draining :
  cover property (@(posedge clk) rst_n && w_in[0] && core_in_reset[1] && drained_in_reset[1]);
  left_reset_beside_open_burst :
  cover property (@(posedge clk) rst_n && in_reset_before[1] && !core_in_reset[1]
      && drained_in_reset[1] && (beats_open[0] != '0));

endmodule
