// Transmit ordering rules, checked against our own record of the posted writes in the queue
module ikr_tx_order_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic contained,

    // entries
    input logic posted_push,
    input logic [IdWidth-1:0] posted_requester_id,
    input logic non_posted_push,
    input ikr_tlp_hdr_t non_posted_hdr,
    input logic completion_push,
    input ikr_tlp_hdr_t completion_hdr,

    // arbiter
    input logic posted_pop,
    input logic non_posted_pop,
    input logic completion_pop,
    input logic [2:0] eligible,

    // queue lengths, for the induction helpers
    input logic [$clog2(Cfg.tx_p_headers+1)-1:0] posted_count,
    input logic [$clog2(Cfg.tx_np_headers+1)-1:0] non_posted_count,
    input logic [$clog2(Cfg.tx_cpl_headers+1)-1:0] completion_count
);

  localparam int unsigned RingWidth = $clog2(Cfg.tx_p_headers) + 1;
  localparam int unsigned RingDepth = 1 << RingWidth;
  localparam int unsigned CountWidth = RingWidth + 2;
  localparam int unsigned Posted = 0;
  localparam int unsigned NonPosted = 1;
  localparam int unsigned Completion = 2;

  typedef logic [CountWidth-1:0] count_t;

  // Posted writes counted in and out, and the requester ID of each one still queued
  count_t posted_in;
  count_t posted_out;
  logic [RingDepth-1:0][IdWidth-1:0] posted_ids;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_in  <= '0;
      posted_out <= '0;
      posted_ids <= '0;
    end else begin
      if (posted_push) begin
        posted_in <= posted_in + 1'b1;
        posted_ids[posted_in[RingWidth-1:0]] <= posted_requester_id;
      end
      if (posted_pop) begin
        posted_out <= posted_out + 1'b1;
      end
    end
  end

  // Posted writes a later TLP must wait for; one entering in the same cycle counts as earlier
  function automatic count_t posted_needed(logic relaxed, logic id_based, logic [IdWidth-1:0] id);
    count_t needed;
    if (relaxed) begin
      return posted_out;
    end
    if (!id_based) begin
      return posted_in + count_t'(posted_push);
    end
    needed = posted_out;
    for (int unsigned offset = 0; offset < RingDepth; offset++) begin
      count_t position;
      position = posted_out + count_t'(offset);
      if ((count_t'(position - posted_out) < count_t'(posted_in - posted_out))
          && (posted_ids[position[RingWidth-1:0]] == id)) begin
        needed = position + 1'b1;
      end
    end
    if (posted_push && (posted_requester_id == id)) begin
      needed = posted_in + 1'b1;
    end
    return needed;
  endfunction

  function automatic logic covered(count_t left, count_t needed);
    count_t difference;
    difference = left - needed;
    return !difference[CountWidth-1];
  endfunction

  // Waiting requests and completions in arrival order
  localparam int unsigned NonPostedDepth = Cfg.tx_np_headers;
  localparam int unsigned CompletionDepth = Cfg.tx_cpl_headers;
  localparam int unsigned NonPostedWidth = $clog2(NonPostedDepth);
  localparam int unsigned CompletionWidth = $clog2(CompletionDepth);

  logic [NonPostedDepth-1:0][CountWidth-1:0] non_posted_needed;
  logic [NonPostedWidth-1:0] non_posted_write;
  logic [NonPostedWidth-1:0] non_posted_read;
  logic [CompletionDepth-1:0][CountWidth-1:0] completion_needed;
  logic [CompletionWidth-1:0] completion_write;
  logic [CompletionWidth-1:0] completion_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      non_posted_needed <= '0;
      non_posted_write  <= '0;
      non_posted_read   <= '0;
      completion_needed <= '0;
      completion_write  <= '0;
      completion_read   <= '0;
    end else begin
      if (non_posted_push) begin
        non_posted_needed[non_posted_write] <= posted_needed(
            1'b0, non_posted_hdr.ido, non_posted_hdr.requester_id
        );
        non_posted_write <= non_posted_write + 1'b1;
      end
      if (non_posted_pop) begin
        non_posted_read <= non_posted_read + 1'b1;
      end
      if (completion_push) begin
        completion_needed[completion_write] <= posted_needed(
            completion_hdr.ro, completion_hdr.ido, completion_hdr.completer_id
        );
        completion_write <= completion_write + 1'b1;
      end
      if (completion_pop) begin
        completion_read <= completion_read + 1'b1;
      end
    end
  end

  // Requests and completions waiting
  count_t non_posted_waiting;
  count_t completion_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      non_posted_waiting <= '0;
      completion_waiting <= '0;
    end else begin
      non_posted_waiting <= non_posted_waiting + count_t'(non_posted_push)
          - count_t'(non_posted_pop);
      completion_waiting <= completion_waiting + count_t'(completion_push)
          - count_t'(completion_pop);
    end
  end

  // Picks of other classes while the posted head could go
  logic [1:0] non_posted_bypasses;
  logic [1:0] completion_bypasses;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      non_posted_bypasses <= '0;
      completion_bypasses <= '0;
    end else if (posted_pop || !eligible[Posted] || contained) begin
      non_posted_bypasses <= '0;
      completion_bypasses <= '0;
    end else begin
      if (non_posted_pop && (non_posted_bypasses != '1)) begin
        non_posted_bypasses <= non_posted_bypasses + 1'b1;
      end
      if (completion_pop && (completion_bypasses != '1)) begin
        completion_bypasses <= completion_bypasses + 1'b1;
      end
    end
  end

  // Properties
  non_posted_after_posted :
  assert property (@(posedge clk) !rst_n || !non_posted_pop || contained || covered(
      posted_out, non_posted_needed[non_posted_read]
  ));
  completion_after_posted :
  assert property (@(posedge clk) !rst_n || !completion_pop || contained || covered(
      posted_out, completion_needed[completion_read]
  ));
  posted_in_flight_bounded :
  assert property (@(posedge clk) !rst_n
      || (count_t'(posted_in - posted_out) <= count_t'(Cfg.tx_p_headers)));
  posted_bypassed_once :
  assert property (@(posedge clk) !rst_n
      || ((non_posted_bypasses <= 2'd1) && (completion_bypasses <= 2'd1)));
  stalled_class_not_picked :
  assert property (@(posedge clk) !rst_n || contained
      || ((!non_posted_pop || eligible[NonPosted]) && (!completion_pop || eligible[Completion])));

  // Induction helpers: our records cover exactly the queued entries
  posted_count_matches :
  assert property (@(posedge clk) !rst_n
      || (count_t'(posted_in - posted_out) == count_t'(posted_count)));
  waiting_counts_match :
  assert property (@(posedge clk) !rst_n || ((non_posted_waiting == count_t'(non_posted_count))
      && (completion_waiting == count_t'(completion_count))
      && (NonPostedWidth'(non_posted_write - non_posted_read) == NonPostedWidth'(non_posted_count))
      && (CompletionWidth'(completion_write - completion_read)
      == CompletionWidth'(completion_count))));

  non_posted_passes_posted :
  cover property (@(posedge clk) rst_n && non_posted_pop && !contained
      && (posted_in != posted_out));
  completion_passes_posted :
  cover property (@(posedge clk) rst_n && completion_pop && !contained
      && (posted_in != posted_out));
  posted_passes_non_posted :
  cover property (@(posedge clk) rst_n && posted_pop && !contained && !eligible[NonPosted]
      && (non_posted_write != non_posted_read));

endmodule
