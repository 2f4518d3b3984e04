// AXI4 protocol checker on one request and response struct pair
`timescale 1ns / 1ps

module ikr_axi_checker
  import ikr_pkg::*;
#(
    parameter string Name = "axi",
    // The design drives the request side (a DMA master), else the response side
    parameter bit DesignIsMaster = 1'b0,
    // The design's master takes every R and B beat outside reset
    parameter bit AlwaysReady = 1'b0,
    parameter type req_t = ikr_axi_req_t,
    parameter type resp_t = ikr_axi_resp_t
) (
    input logic  clk,
    input logic  rst_n,
    input req_t  req,
    input resp_t resp
);
  localparam int unsigned IdWidth = $bits(req.aw.id);
  localparam int unsigned IdCount = 2 ** IdWidth;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned MasterMaxLen = 8;
  localparam logic [3:0] MasterCache = 4'b0010;

  int unsigned aw_len[$];
  int unsigned aw_id[$];
  int unsigned aw_offset[$];  // byte lane of the first beat's address
  int unsigned w_bursts[$];
  int unsigned w_beat;
  int unsigned writes_ready[IdCount];
  int unsigned r_len[IdCount][$];
  int unsigned r_beat[IdCount];
  int unsigned checked_bursts;

  function automatic void fail(string what);
    ikr_model_pkg::ikr_model_error($sformatf("%s AXI checker: %s", Name, what));
  endfunction

  function automatic void clear();
    aw_len.delete();
    aw_id.delete();
    aw_offset.delete();
    w_bursts.delete();
    w_beat = 0;
    for (int id = 0; id < int'(IdCount); id++) begin
      writes_ready[id] = 0;
      r_len[id].delete();
      r_beat[id] = 0;
    end
  endfunction

  // Burst form of an address beat the design issues. Each link core uses its ID 0, and a port's
  // master sets the bit above a core's IDs for link B.
  function automatic void check_master_burst(
      string channel, logic [IdWidth-1:0] id, logic [AddrWidth-1:0] addr,
      logic [AxiLenWidth-1:0] len, logic [2:0] size, logic [1:0] burst, logic lock,
      logic [3:0] cache, logic [2:0] prot, logic [3:0] qos, logic [3:0] region);
    longint unsigned first;
    longint unsigned last;
    if (id[AxiIdWidth-1:0] != '0)
      fail($sformatf("%s ID %03h, each link core uses its ID 0", channel, id));
    if (burst != AxiBurstIncr) fail($sformatf("%s burst type %0d", channel, burst));
    if (size != 3'd6) fail($sformatf("%s SIZE %0d, expected 64 bytes", channel, size));
    if (int'(len) > MasterMaxLen)
      fail($sformatf("%s LEN %0d above %0d", channel, len, MasterMaxLen));
    if (cache != MasterCache) fail($sformatf("%s CACHE %b", channel, cache));
    if (lock != 1'b0 || qos != '0 || region != '0 || prot != 3'b010)
      fail($sformatf("%s LOCK, QOS, REGION or PROT bits set", channel));
    first = longint'(addr) & ~longint'(63);
    last  = first + 64 * (longint'(len) + 1) - 1;
    if (first / longint'(PageBytes) != last / longint'(PageBytes))
      fail($sformatf("%s at %016h LEN %0d crosses 4 KB", channel, addr, len));
    if (addr[1:0] != 2'b00) fail($sformatf("%s address %016h not DW aligned", channel, addr));
  endfunction

  // Pair address and data bursts in order
  function automatic void match_writes();
    while (aw_len.size() != 0 && w_bursts.size() != 0) begin
      int unsigned len = aw_len.pop_front();
      int unsigned id = aw_id.pop_front();
      int unsigned beats = w_bursts.pop_front();
      void'(aw_offset.pop_front());
      if (beats != len + 1)
        fail($sformatf("write ID %03h has %0d W beats for LEN %0d", id, beats, len));
      writes_ready[id]++;
      checked_bursts++;
    end
  endfunction

  // Transfers of this edge. The monitor state is updated in order within one edge, so the
  // blocking assignments are intended.
  // verilator lint_off BLKSEQ
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear();
    else begin
      if (req.aw_valid && resp.aw_ready) begin
        if (DesignIsMaster)
          check_master_burst("AW", req.aw.id, req.aw.addr, req.aw.len, req.aw.size, req.aw.burst,
                             req.aw.lock, req.aw.cache, req.aw.prot, req.aw.qos, req.aw.region);
        aw_len.push_back(int'(req.aw.len));
        aw_id.push_back(int'(req.aw.id));
        aw_offset.push_back(int'(req.aw.addr[5:0]));
      end

      // W follows AW order, and no byte below the address of a burst is written
      if (req.w_valid && resp.w_ready) begin
        if (DesignIsMaster && w_beat == 0 && aw_len.size() <= w_bursts.size())
          fail($sformatf("W beat before its AW was accepted, AW valid %b", req.aw_valid));
        if (w_beat == 0 && w_bursts.size() < aw_offset.size() &&
            (req.w.strb & ((BeatBytes'(1) << aw_offset[w_bursts.size()]) - 1)) != '0)
          fail($sformatf(
               "first W beat strobes %016h below byte %0d of its address",
               req.w.strb,
               aw_offset[w_bursts.size()]
               ));
        w_beat++;
        if (req.w.last) begin
          w_bursts.push_back(w_beat);
          w_beat = 0;
        end
      end
      match_writes();

      if (req.ar_valid && resp.ar_ready) begin
        if (DesignIsMaster)
          check_master_burst("AR", req.ar.id, req.ar.addr, req.ar.len, req.ar.size, req.ar.burst,
                             req.ar.lock, req.ar.cache, req.ar.prot, req.ar.qos, req.ar.region);
        r_len[int'(req.ar.id)].push_back(int'(req.ar.len));
      end

      if (resp.b_valid && req.b_ready) begin
        if (writes_ready[int'(resp.b.id)] == 0)
          fail($sformatf("B for ID %03h with no write whose AW and last W were accepted", resp.b.id
               ));
        else writes_ready[int'(resp.b.id)]--;
      end

      if (resp.r_valid && req.r_ready) begin
        automatic int id = int'(resp.r.id);
        if (r_len[id].size() == 0) fail($sformatf("R for ID %03h with no read outstanding", id));
        else begin
          automatic bit last_expected = r_beat[id] == r_len[id][0];
          if (resp.r.last != last_expected)
            fail($sformatf(
                 "R ID %03h beat %0d of LEN %0d has RLAST %0d",
                 id,
                 r_beat[id],
                 r_len[id][0],
                 resp.r.last
                 ));
          if (resp.r.last || last_expected) begin
            void'(r_len[id].pop_front());
            r_beat[id] = 0;
          end else r_beat[id]++;
        end
      end
    end
  end

  // verilator lint_on BLKSEQ

  // Nothing accepted or offered by the design in reset
  int unsigned reset_cycles;

  // The first clock edge of the run is skipped: from a two-state start state, resets derived
  // inside the design take effect only at that edge
  bit first_edge_seen;

  always @(posedge clk) begin
    first_edge_seen <= 1'b1;
    if (rst_n && first_edge_seen && DesignIsMaster && AlwaysReady && !(req.r_ready && req.b_ready))
      fail($sformatf("R ready %b and B ready %b outside reset", req.r_ready, req.b_ready));
    if (rst_n) reset_cycles <= 0;
    else if (first_edge_seen) begin
      reset_cycles <= reset_cycles + 1;
      if (DesignIsMaster) begin
        if (req.aw_valid || req.w_valid || req.ar_valid)
          fail($sformatf(
               "AW, W, AR valid %b%b%b in cycle %0d of reset",
               req.aw_valid,
               req.w_valid,
               req.ar_valid,
               reset_cycles
               ));
      end else if (resp.aw_ready || resp.w_ready || resp.ar_ready || resp.b_valid || resp.r_valid)
        fail($sformatf(
             "AW, W, AR ready %b%b%b, B, R valid %b%b in cycle %0d of reset",
             resp.aw_ready,
             resp.w_ready,
             resp.ar_ready,
             resp.b_valid,
             resp.r_valid,
             reset_cycles
             ));
    end
  end

  // Handshake stability
`ifndef SYNTHESIS
  property p_hold(logic valid, logic ready, logic [$bits(
req.aw
)-1:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  property p_hold_w(logic valid, logic ready, logic [$bits(
req.w
)-1:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  property p_hold_b(logic valid, logic ready, logic [$bits(
resp.b
)-1:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  property p_hold_r(logic valid, logic ready, logic [$bits(
resp.r
)-1:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(req.aw_valid, resp.aw_ready, req.aw))
  else fail("AW valid dropped or AW changed before AWREADY");
  a_w_hold :
  assert property (p_hold_w(req.w_valid, resp.w_ready, req.w))
  else fail("W valid dropped or W changed before WREADY");
  a_ar_hold :
  assert property (p_hold(req.ar_valid, resp.ar_ready, req.ar))
  else fail("AR valid dropped or AR changed before ARREADY");
  a_b_hold :
  assert property (p_hold_b(resp.b_valid, req.b_ready, resp.b))
  else fail("B valid dropped or B changed before BREADY");
  a_r_hold :
  assert property (p_hold_r(resp.r_valid, req.r_ready, resp.r))
  else fail("R valid dropped or R changed before RREADY");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        req.aw_valid,
        req.w_valid,
        req.ar_valid,
        req.b_ready,
        req.r_ready,
        resp.aw_ready,
        resp.w_ready,
        resp.ar_ready,
        resp.b_valid,
        resp.r_valid
      }
  ))
  else fail("handshake signal unknown");
`endif
endmodule
