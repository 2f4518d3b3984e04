// Transmit ordering arbiter.
// It looks at the heads of the posted, non-posted and completion queues, lets a head go only when
// its payload is stored, its stamp is covered by the posted TLPs that have left and the partner's
// credits cover it, and rotates among the eligible classes. Chosen TLPs wait in a two-entry output
// queue until the flit packer takes them, so the streamer can read a short TLP's successor ahead;
// while contained, heads are dropped instead and their buffer slots are freed at once, without an
// order to the payload streamer. Heads go only while tlp_enable is high, and in L0 a ready head
// that cannot go, for credit or because TLPs are not yet enabled, is reported as waiting.
module ikr_tx_arbiter
  import ikr_pkg::*;
  import ikr_order_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic tlp_enable,
    input logic contained,

    // queue heads
    input  logic              p_head_valid,
    input  ikr_tlp_hdr_t      p_head,
    input  logic              p_head_stored,
    output logic              p_pop,
    input  logic              np_head_valid,
    input  ikr_tx_np_entry_t  np_head,
    output logic              np_pop,
    input  logic              cpl_head_valid,
    input  ikr_tx_cpl_entry_t cpl_head,
    output logic              cpl_pop,

    // posted TLPs that have left
    output logic [TxStampWidth-1:0] p_left_total,
    output logic [1:0] posted_dropped_increment,

    // partner credits
    input  ikr_credit_t [                2:0] tx_credit_room,
    input  logic        [                2:0] tx_header_infinite,
    input  logic        [                2:0] tx_data_infinite,
    output logic                              tx_consume_valid,
    output ikr_class_e                        tx_consume_class,
    output logic        [DataCreditWidth-1:0] tx_consume_data,
    output logic        [                2:0] tx_class_waiting,

    // payload streamer
    output logic                             job_valid,
    input  logic                             job_ready,
    output ikr_tx_job_t                      job,
    input  logic                             header_open,
    input  logic                             first_beat_stored,
    output logic                             payload_start,
    output logic        [SlotBeatsWidth-1:0] payload_beats,

    // buffer slots of dropped TLPs
    output logic [SlotBeatsWidth-1:0] posted_drop_slots,
    output logic [SlotBeatsWidth-1:0] cpl_drop_slots,

    // to the flit packer
    output logic         tx_tlp_hdr_valid,
    input  logic         tx_tlp_hdr_ready,
    output ikr_tlp_hdr_t tx_tlp_hdr
);

  localparam int unsigned ClassCount = 3;
  localparam int unsigned Posted = 0;
  localparam int unsigned NonPosted = 1;
  localparam int unsigned Completion = 2;
  localparam int unsigned NoClass = 3;
  localparam int unsigned SelectCount = 4;

  typedef logic [ClassCount-1:0] class_mask_t;

  // Stamp compare modulo 2^TxStampWidth
  function automatic logic covered(logic [TxStampWidth-1:0] count, logic [TxStampWidth-1:0] stamp);
    logic [TxStampWidth-1:0] difference;
    difference = count - stamp;
    return !difference[TxStampWidth-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Head properties
  // ---------------------------------------------------------------------------
  // Indexed by the 2-bit class code; the code of no class reads as an empty head
  ikr_tlp_hdr_t head_hdr[SelectCount];
  logic [DataCreditWidth-1:0] need_data[SelectCount];
  logic [SlotBeatsWidth-1:0] job_beats[SelectCount];
  logic [SlotBeatsWidth-1:0] packer_beats[SelectCount];
  class_mask_t head_ready;
  class_mask_t credit_ok;
  class_mask_t eligible;
  class_mask_t droppable;
  logic cpl_abort;
  logic np_covered;
  logic cpl_covered;
  logic np_met;
  logic cpl_met;
  logic [BucketCount-1:0][TxStampWidth-1:0] p_left_bucket;

  assign head_hdr[Posted] = p_head;
  assign head_hdr[NonPosted] = np_head.hdr;
  assign head_hdr[Completion] = cpl_head.hdr;
  assign head_hdr[NoClass] = '0;
  assign need_data[NoClass] = '0;
  assign job_beats[NoClass] = '0;
  assign packer_beats[NoClass] = '0;
  assign cpl_abort = ikr_cpl_aborted(cpl_head.hdr.kind, cpl_head.hdr.status);

  assign need_data[Posted] = ikr_data_units(p_head.length);
  assign need_data[NonPosted] = ikr_kind_has_data(
      np_head.hdr.kind
  ) ? ikr_data_units(
      np_head.hdr.length
  ) : '0;
  assign need_data[Completion] = (cpl_head.hdr.kind == KindCplData) && !cpl_abort ? ikr_data_units(
      cpl_head.hdr.length
  ) : '0;

  assign job_beats[Posted] = ikr_payload_beats(p_head.length);
  assign job_beats[NonPosted] = ikr_kind_has_data(np_head.hdr.kind) ? SlotBeatsWidth'(1) : '0;
  assign job_beats[Completion] = (cpl_head.hdr.kind == KindCplData) ? ikr_payload_beats(
      cpl_head.hdr.length
  ) : '0;

  assign packer_beats[Posted] = job_beats[Posted];
  assign packer_beats[NonPosted] = job_beats[NonPosted];
  assign packer_beats[Completion] = cpl_abort ? '0 : job_beats[Completion];

  // Stamps
  assign np_covered = np_head.hdr.ido ? covered(
      p_left_bucket[np_head.stamp.bucket], np_head.stamp.bucket_count
  ) : covered(
      p_left_total, np_head.stamp.total
  );
  assign cpl_covered = cpl_head.hdr.ro || (cpl_head.hdr.ido ? covered(
      p_left_bucket[cpl_head.stamp.bucket], cpl_head.stamp.bucket_count
  ) : covered(
      p_left_total, cpl_head.stamp.total
  ));

  // A head once covered stays covered until it leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_met  <= 1'b0;
      cpl_met <= 1'b0;
    end else begin
      np_met  <= np_head_valid && !np_pop && (np_met || np_covered);
      cpl_met <= cpl_head_valid && !cpl_pop && (cpl_met || cpl_covered);
    end
  end

  assign head_ready[Posted] = p_head_valid && p_head_stored;
  assign head_ready[NonPosted] = np_head_valid && np_met;
  assign head_ready[Completion] = cpl_head_valid && cpl_met;

  // ---------------------------------------------------------------------------
  // Credits, less what the output queue holds and what left it in the previous cycle
  // ---------------------------------------------------------------------------
  // Credits are consumed when the packer takes a header, and tx_credit_room shows that from the
  // second cycle on. A TLP therefore counts here from its pick until the cycle after it leaves.
  localparam int unsigned HeldHeaderWidth = 2;
  localparam int unsigned HeldDataWidth = DataCreditWidth + 2;

  logic [HeldHeaderWidth-1:0] held_header[ClassCount];
  logic [HeldDataWidth-1:0] held_data[ClassCount];
  logic released_valid;
  ikr_class_e released_class;
  logic [DataCreditWidth-1:0] released_data;

  always_comb begin
    for (int unsigned index = 0; index < ClassCount; index++) begin
      logic header_ok;
      logic data_ok;
      header_ok = tx_header_infinite[index]
          || (tx_credit_room[index].header > HeaderCreditWidth'(held_header[index]));
      data_ok = tx_data_infinite[index]
          || ((HeldDataWidth'(need_data[index]) + held_data[index])
              <= HeldDataWidth'(tx_credit_room[index].data));
      credit_ok[index] = header_ok && data_ok;
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  localparam int unsigned OutputDepth = 2;

  typedef struct packed {
    ikr_tlp_hdr_t hdr;
    ikr_class_e tlp_class;
    logic [DataCreditWidth-1:0] data;
    logic [SlotBeatsWidth-1:0] beats;
  } output_entry_t;

  output_entry_t output_head;
  output_entry_t output_tail;
  output_entry_t picked_entry;
  logic [1:0] output_count;
  logic pending_valid;
  ikr_class_e pending_class;
  logic [1:0] pick;
  logic pick_any;
  logic pick_valid;
  logic [1:0] drop;
  logic drop_valid;
  logic pending_drop;
  logic handover;
  logic output_pop;
  ikr_tlp_hdr_t picked_hdr;

  assign pending_valid = (output_count != '0);
  assign pending_class = output_head.tlp_class;

  // The free entry is judged on the registered count alone, so the packer's ready does not reach
  // the pick; a full queue picks again in the cycle after a hand-over.
  assign eligible = head_ready & credit_ok;
  assign pick_valid = pick_any && (output_count != 2'(OutputDepth)) && job_ready && tlp_enable &&
      !contained;

  // Classes in turn, starting after the last one picked
  ikr_round_robin_pick #(
      .Count(ClassCount)
  ) u_class_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (eligible),
      .advance   (pick_valid),
      .pick_valid(pick_any),
      .pick      (pick)
  );

  // Drops while contained, posted first. A drop sends no order to the streamer, which may sit
  // behind a TLP in transfer that the packer never takes (full replay window, link going to
  // disabled), so the dropped slots are freed here. The queues stop writing their payload RAMs
  // while contained, so slots freed out of order cannot overwrite the beats still offered.
  assign droppable = {cpl_head_valid, np_head_valid, p_head_valid && p_head_stored};
  assign drop = droppable[Posted] ? 2'(Posted) : (droppable[NonPosted] ? 2'(NonPosted) :
      2'(Completion));
  assign drop_valid = contained && (droppable != '0);
  assign pending_drop = contained && pending_valid;
  assign posted_drop_slots = (drop_valid && (drop == 2'(Posted))) ? job_beats[Posted] : '0;
  assign cpl_drop_slots = (drop_valid && (drop == 2'(Completion))) ? job_beats[Completion] : '0;

  assign p_pop = (pick_valid && (pick == 2'(Posted))) || (drop_valid && (drop == 2'(Posted)));
  assign np_pop = (pick_valid && (pick == 2'(NonPosted)))
      || (drop_valid && (drop == 2'(NonPosted)));
  assign cpl_pop = (pick_valid && (pick == 2'(Completion)))
      || (drop_valid && (drop == 2'(Completion)));

  // Aborted completions go out without data
  always_comb begin
    picked_hdr = head_hdr[pick];
    if ((pick == 2'(Completion)) && cpl_abort) begin
      picked_hdr.kind   = KindCpl;
      picked_hdr.length = '0;
    end
  end

  assign picked_entry = '{
          hdr: picked_hdr,
          tlp_class: ikr_class_e'(pick),
          data: need_data[pick],
          beats: packer_beats[pick]
      };

  // Payload order for the streamer
  always_comb begin
    job_valid = pick_valid && (job_beats[pick] != '0);
    job.source = ikr_class_e'(pick);
    job.discard = (pick == 2'(Completion)) && cpl_abort;
    job.beats = job_beats[pick];
    job.bytes = PayloadBytesWidth'({head_hdr[pick].length, 2'b00});
    job.data = np_head.data;
  end

  // Output queue, one entry leaves a cycle, dropped ones too
  assign handover   = tx_tlp_hdr_valid && tx_tlp_hdr_ready;
  assign output_pop = handover || pending_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_count <= '0;
    end else begin
      output_count <= output_count + 2'(pick_valid) - 2'(output_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_head <= '0;
      output_tail <= '0;
    end else begin
      if (output_pop) begin
        output_head <= (pick_valid && (output_count == 2'd1)) ? picked_entry : output_tail;
      end else if (pick_valid && (output_count == '0)) begin
        output_head <= picked_entry;
      end
      if (pick_valid && ((output_count == 2'd1) != output_pop)) begin
        output_tail <= picked_entry;
      end
    end
  end

  // Held credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_valid <= 1'b0;
      released_class <= ClassNone;
      released_data  <= '0;
      for (int unsigned index = 0; index < ClassCount; index++) begin
        held_header[index] <= '0;
        held_data[index]   <= '0;
      end
    end else begin
      released_valid <= output_pop;
      released_class <= output_head.tlp_class;
      released_data  <= output_head.data;
      for (int unsigned index = 0; index < ClassCount; index++) begin
        logic picked_here;
        logic released_here;
        picked_here   = pick_valid && (pick == 2'(index));
        released_here = released_valid && (released_class == ikr_class_e'(index));
        held_header[index] <= held_header[index] + HeldHeaderWidth'(picked_here)
            - HeldHeaderWidth'(released_here);
        held_data[index] <= held_data[index]
            + (picked_here ? HeldDataWidth'(need_data[index]) : '0)
            - (released_here ? HeldDataWidth'(released_data) : '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Posted counts and drops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_left_total  <= '0;
      p_left_bucket <= '0;
    end else if (p_pop) begin
      p_left_total <= p_left_total + 1'b1;
      // Each bucket increments on its own, so the head's requester ID only selects the enable
      for (int unsigned bucket = 0; bucket < BucketCount; bucket++) begin
        if (p_head.requester_id[BucketWidth-1:0] == BucketWidth'(bucket)) begin
          p_left_bucket[bucket] <= p_left_bucket[bucket] + 1'b1;
        end
      end
    end
  end

  assign posted_dropped_increment = 2'(drop_valid && (drop == 2'(Posted)))
      + 2'(pending_drop && (pending_class == ClassPosted));

  // ---------------------------------------------------------------------------
  // Packer and credit manager
  // ---------------------------------------------------------------------------
  // The header may go with the final beat of the TLP before it, and its own first beat must
  // then already wait behind that beat
  assign tx_tlp_hdr_valid = pending_valid && header_open
      && ((output_head.beats == '0) || first_beat_stored) && tlp_enable && !contained;
  assign tx_tlp_hdr = output_head.hdr;
  assign payload_start = handover;
  assign payload_beats = output_head.beats;

  assign tx_consume_valid = handover;
  assign tx_consume_class = output_head.tlp_class;
  assign tx_consume_data = output_head.data;

  // A head held in L0 because the partner has not been seen yet counts as waiting, so a partner
  // whose payload and NOP flits all fail ends in credit starvation instead of holding the queues.
  class_mask_t head_held;
  assign head_held = head_ready & ~({ClassCount{tlp_enable}} & credit_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_class_waiting <= '0;
    end else begin
      tx_class_waiting <= (link_up && !contained) ? head_held : '0;
    end
  end

`ifndef SYNTHESIS
  header_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_tlp_hdr_valid && !tx_tlp_hdr_ready |=> (tx_tlp_hdr_valid && $stable(
      tx_tlp_hdr
  )) || !tlp_enable || contained);
  one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({p_pop, np_pop, cpl_pop}));
  pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!p_pop || p_head_valid) && (!np_pop || np_head_valid) && (!cpl_pop || cpl_head_valid));
  posted_stored_before_pop :
  assert property (@(posedge clk) disable iff (!rst_n) p_pop |-> p_head_stored);
  nothing_offered_before_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !tlp_enable |-> !tx_tlp_hdr_valid);
  enable_only_in_l0 :
  assert property (@(posedge clk) disable iff (!rst_n) tlp_enable |-> link_up);
  waiting_only_in_l0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_up || contained |=> tx_class_waiting == '0);
  held_head_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_up && !tlp_enable && !contained |=> tx_class_waiting == $past(
      head_ready
  ));
  non_posted_after_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && (pick == 2'(NonPosted)) && !np_head.hdr.ido
      |-> covered(
      p_left_total, np_head.stamp.total
  ));
  completion_after_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && (pick == 2'(Completion)) && !cpl_head.hdr.ro && !cpl_head.hdr.ido
      |-> covered(
      p_left_total, cpl_head.stamp.total
  ));
  credit_covers_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> credit_ok[pick]);
  job_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_ready);
  drop_sends_no_order :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> !job_valid);
  drop_only_contained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (posted_drop_slots != '0) || (cpl_drop_slots != '0) |-> contained);
  header_only_with_final_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !header_open |-> !tx_tlp_hdr_valid);
  // A stored posted head with credits is taken as soon as the output queue has room and the
  // streamer takes orders. Only another eligible class may go ahead of it, never a non-posted head
  // that is still waiting for its stamp or credits, and never an empty cycle that leaves the packer
  // a NOP.
  posted_never_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tlp_enable && !contained && eligible[Posted] && (output_count != 2'(OutputDepth)) && job_ready
      |-> pick_valid && eligible[pick]);
  output_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) output_count <= 2'(OutputDepth));
  held_credits_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pending_valid && !released_valid |-> (held_header[Posted] == '0)
      && (held_header[NonPosted] == '0) && (held_header[Completion] == '0));
  posted_held_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
      tlp_enable && !contained && eligible[Posted] && pending_valid
      && (pending_class == ClassNonPosted));
`endif

endmodule
