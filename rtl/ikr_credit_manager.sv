// Credit manager of one port. The transmit side keeps the partner's cumulative limits and our
// use of them, and shows the room left per class; the receive side grows our advertised limits
// as the receive queues free space, rotates the updates through the classes, and flags a partner
// that sends beyond the limit it was given or that starves a class for too long.
module ikr_credit_manager
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input ikr_port_control_t control,
    input logic tick_us,
    input logic link_up,
    input logic partner_credit_valid,
    input ikr_credit_t partner_posted,
    input ikr_credit_t partner_non_posted,
    input ikr_credit_t partner_completion,
    output ikr_credit_t advertised_posted,
    output ikr_credit_t advertised_non_posted,
    output ikr_credit_t advertised_completion,
    input logic flit_valid,
    input logic flit_half,
    input logic flit_good,
    input ikr_link_control_t flit_control,
    output ikr_credit_t [2:0] tx_credit_room,
    output logic [2:0] tx_header_infinite,
    output logic [2:0] tx_data_infinite,
    input logic tx_consume_valid,
    input ikr_class_e tx_consume_class,
    input logic [DataCreditWidth-1:0] tx_consume_data,
    input logic [2:0] tx_class_waiting,
    input logic window_full,
    input logic rx_consume_valid,
    input ikr_class_e rx_consume_class,
    input logic [DataCreditWidth-1:0] rx_consume_data,
    input logic [HeaderWidth-1:0] rx_consume_hdr,
    input logic rx_release_valid,
    input ikr_class_e rx_release_class,
    input logic [DataCreditWidth-1:0] rx_release_data,
    input logic rx_drop_valid,
    input ikr_class_e rx_drop_class,
    input logic [DataCreditWidth-1:0] rx_drop_data,
    output ikr_class_e update_class,
    output ikr_credit_t update_credit,
    input logic update_sent,
    output ikr_error_report_t report
);

  localparam int unsigned ClassCount = 3;
  localparam int unsigned PaddingBytes = 48;
  localparam int unsigned PostedDataUnits =
      (Cfg.rx_p_payload_bytes - PaddingBytes * Cfg.rx_p_headers) / CreditUnitBytes;
  localparam ikr_credit_t AdvertisedPosted = '{
      header: HeaderCreditWidth'(Cfg.rx_p_headers),
      data: DataCreditWidth'(PostedDataUnits)
  };
  // One DW of data for each non-posted header
  localparam ikr_credit_t AdvertisedNonPosted = '{
      header: HeaderCreditWidth'(Cfg.rx_np_headers),
      data: DataCreditWidth'(Cfg.rx_np_headers)
  };
  localparam ikr_credit_t AdvertisedCompletion = '0;
  localparam ikr_credit_t [ClassCount-1:0] AdvertisedInitial = {
    AdvertisedCompletion, AdvertisedNonPosted, AdvertisedPosted
  };
  localparam int unsigned TimerWidth = 16;

  typedef logic [HeaderCreditWidth-1:0] header_count_t;
  typedef logic [DataCreditWidth-1:0] data_count_t;

  assign advertised_posted = AdvertisedPosted;
  assign advertised_non_posted = AdvertisedNonPosted;
  assign advertised_completion = AdvertisedCompletion;

  // ---------------------------------------------------------------------------
  // Transmit side, the partner's credits
  // ---------------------------------------------------------------------------
  logic                         partner_known;
  ikr_credit_t [ClassCount-1:0] partner_initial;
  ikr_credit_t [ClassCount-1:0] tx_limit;
  ikr_credit_t [ClassCount-1:0] tx_used;
  ikr_credit_t [ClassCount-1:0] tx_limit_next;
  ikr_credit_t [ClassCount-1:0] tx_used_next;
  logic                         update_seen;
  ikr_credit_t                  received;

  // A good payload or NOP flit's update, taken once per flit
  assign update_seen = flit_valid && !flit_half && flit_good && partner_known
      && (flit_control.flit_type inside {FlitNop, FlitPayload})
      && (flit_control.credit_class != ClassNone);
  assign received = '{header: flit_control.header_limit, data: flit_control.data_limit};

  always_comb begin
    tx_limit_next = tx_limit;
    tx_used_next  = tx_used;
    for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
      if (update_seen && flit_control.credit_class == ikr_class_e'(class_index)) begin
        if (partner_initial[class_index].header != '0
            && header_count_t'(received.header - tx_limit[class_index].header)
            <= partner_initial[class_index].header) begin
          tx_limit_next[class_index].header = received.header;
        end
        if (partner_initial[class_index].data != '0
            && data_count_t'(received.data - tx_limit[class_index].data)
            <= partner_initial[class_index].data) begin
          tx_limit_next[class_index].data = received.data;
        end
      end
      if (tx_consume_valid && tx_consume_class == ikr_class_e'(class_index)) begin
        tx_used_next[class_index].header = tx_used[class_index].header + 1'b1;
        tx_used_next[class_index].data   = tx_used[class_index].data + tx_consume_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partner_known <= 1'b0;
      partner_initial <= '0;
      tx_limit <= '0;
      tx_used <= '0;
      tx_credit_room <= '0;
      tx_header_infinite <= '0;
      tx_data_infinite <= '0;
    end else if (!partner_known) begin
      if (partner_credit_valid) begin
        partner_known <= 1'b1;
        partner_initial <= {partner_completion, partner_non_posted, partner_posted};
        tx_limit <= {partner_completion, partner_non_posted, partner_posted};
        tx_credit_room <= {partner_completion, partner_non_posted, partner_posted};
        for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
          tx_header_infinite[class_index] <= (class_index == 0) ? (partner_posted.header == '0)
              : (class_index == 1) ? (partner_non_posted.header == '0)
              : (partner_completion.header == '0);
          tx_data_infinite[class_index] <= (class_index == 0) ? (partner_posted.data == '0)
              : (class_index == 1) ? (partner_non_posted.data == '0)
              : (partner_completion.data == '0);
        end
      end
    end else begin
      tx_limit <= tx_limit_next;
      tx_used  <= tx_used_next;
      for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
        tx_credit_room[class_index].header <= tx_limit_next[class_index].header
            - tx_used_next[class_index].header;
        tx_credit_room[class_index].data <= tx_limit_next[class_index].data
            - tx_used_next[class_index].data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Receive side, our advertised credits
  // ---------------------------------------------------------------------------
  ikr_credit_t [ClassCount-1:0] rx_limit;
  ikr_credit_t [ClassCount-1:0] rx_sent;
  ikr_credit_t [ClassCount-1:0] rx_consumed;
  ikr_credit_t [ClassCount-1:0] rx_released;
  logic        [ClassCount-1:0] overflow;
  logic                         overflow_seen;

  always_comb begin
    for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
      overflow[class_index] = 1'b0;
      if (rx_consume_valid && rx_consume_class == ikr_class_e'(class_index)) begin
        if (AdvertisedInitial[class_index].header != '0
            && rx_sent[class_index].header == rx_consumed[class_index].header) begin
          overflow[class_index] = 1'b1;
        end
        if (AdvertisedInitial[class_index].data != '0
            && data_count_t'(rx_sent[class_index].data - rx_consumed[class_index].data)
            < rx_consume_data) begin
          overflow[class_index] = 1'b1;
        end
      end
    end
  end

  // Credits freed this cycle, by a queue and by a dropped request
  logic [ClassCount-1:0][1:0] free_headers;
  logic [ClassCount-1:0][DataCreditWidth-1:0] free_data;

  always_comb begin
    for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
      free_headers[class_index] = '0;
      free_data[class_index] = '0;
      if (rx_release_valid && rx_release_class == ikr_class_e'(class_index)) begin
        free_headers[class_index] = free_headers[class_index] + 2'd1;
        free_data[class_index] = free_data[class_index] + rx_release_data;
      end
      if (rx_drop_valid && rx_drop_class == ikr_class_e'(class_index)) begin
        free_headers[class_index] = free_headers[class_index] + 2'd1;
        free_data[class_index] = free_data[class_index] + rx_drop_data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_limit <= AdvertisedInitial;
      rx_sent <= AdvertisedInitial;
      rx_consumed <= '0;
      rx_released <= '0;
      update_class <= ClassPosted;
      overflow_seen <= 1'b0;
    end else begin
      for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
        if (free_headers[class_index] != '0) begin
          rx_limit[class_index].header <= rx_limit[class_index].header
              + HeaderCreditWidth'(free_headers[class_index]);
          rx_limit[class_index].data <= rx_limit[class_index].data + free_data[class_index];
          rx_released[class_index].header <= rx_released[class_index].header
              + HeaderCreditWidth'(free_headers[class_index]);
          rx_released[class_index].data <= rx_released[class_index].data + free_data[class_index];
        end
        if (rx_consume_valid && rx_consume_class == ikr_class_e'(class_index)) begin
          rx_consumed[class_index].header <= rx_consumed[class_index].header + 1'b1;
          rx_consumed[class_index].data   <= rx_consumed[class_index].data + rx_consume_data;
        end
      end

      // Rotate P, NP, Cpl, one class per flit sent
      if (update_sent) begin
        for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
          if (update_class == ikr_class_e'(class_index)) begin
            rx_sent[class_index] <= update_credit;
          end
        end
        unique case (update_class)
          ClassPosted: update_class <= ClassNonPosted;
          ClassNonPosted: update_class <= ClassCpl;
          default: update_class <= ClassPosted;
        endcase
      end
      overflow_seen <= overflow_seen || (overflow != '0);
    end
  end

  // Completion credits are infinite and always advertised as zero
  always_comb begin
    unique case (update_class)
      ClassPosted: update_credit = rx_limit[ClassPosted];
      ClassNonPosted: update_credit = rx_limit[ClassNonPosted];
      default: update_credit = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Starvation timers
  // ---------------------------------------------------------------------------
  logic [ClassCount-1:0][TimerWidth-1:0] starve_time;
  logic [ClassCount-1:0]                 starve_fired;
  logic [ClassCount-1:0]                 starve_running;
  logic [ClassCount-1:0]                 starve_expire;

  always_comb begin
    for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
      starve_running[class_index] = link_up
          && (tx_class_waiting[class_index] || window_full)
          && !(tx_consume_valid && tx_consume_class == ikr_class_e'(class_index));
      starve_expire[class_index] = starve_running[class_index] && tick_us
          && !starve_fired[class_index] && (control.starvation_timeout_us != '0)
          && (starve_time[class_index] + 1'b1 >= control.starvation_timeout_us);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_time  <= '0;
      starve_fired <= '0;
    end else begin
      for (int unsigned class_index = 0; class_index < ClassCount; class_index++) begin
        if (!starve_running[class_index]) begin
          starve_time[class_index]  <= '0;
          starve_fired[class_index] <= 1'b0;
        end else if (tick_us) begin
          if (starve_time[class_index] != '1) begin
            starve_time[class_index] <= starve_time[class_index] + 1'b1;
          end
          starve_fired[class_index] <= starve_fired[class_index] || starve_expire[class_index];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report <= '0;
    end else begin
      report <= '0;
      report.events[ErrCreditOverflow] <= (overflow != '0);
      report.events[ErrCreditStarvation] <= (starve_expire != '0);
      if (overflow != '0) begin
        report.header_valid <= 1'b1;
        report.header <= rx_consume_hdr;
      end
    end
  end

`ifndef SYNTHESIS
  // Place invariants: the credits of a finite field are in exactly one place
  for (genvar class_index = 0; class_index < ClassCount - 1; class_index++) begin : g_places
    rx_header_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        header_count_t'(rx_limit[class_index].header - rx_released[class_index].header)
        == AdvertisedInitial[class_index].header);
    rx_data_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_count_t'(rx_limit[class_index].data - rx_released[class_index].data)
        == AdvertisedInitial[class_index].data);
    // A partner that overflowed has been paid back credits it never had; the port is contained
    rx_unadvertised_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || overflow_seen)
        header_count_t'(rx_limit[class_index].header - rx_sent[class_index].header)
        <= AdvertisedInitial[class_index].header
        && data_count_t'(rx_limit[class_index].data - rx_sent[class_index].data)
        <= AdvertisedInitial[class_index].data);
    rx_held_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || overflow_seen)
        header_count_t'(rx_consumed[class_index].header - rx_released[class_index].header)
        <= AdvertisedInitial[class_index].header
        && data_count_t'(rx_consumed[class_index].data - rx_released[class_index].data)
        <= AdvertisedInitial[class_index].data);
  end

  for (genvar class_index = 0; class_index < ClassCount; class_index++) begin : g_transmit
    tx_room_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        partner_known |-> (tx_header_infinite[class_index]
        || tx_credit_room[class_index].header <= partner_initial[class_index].header)
        && (tx_data_infinite[class_index]
        || tx_credit_room[class_index].data <= partner_initial[class_index].data));
    tx_use_within_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_consume_valid && tx_consume_class == ikr_class_e'(class_index)
        |-> partner_known && (tx_header_infinite[class_index]
        || tx_credit_room[class_index].header != '0)
        && (tx_data_infinite[class_index]
        || tx_credit_room[class_index].data >= tx_consume_data));
  end

  update_class_known :
  assert property (@(posedge clk) disable iff (!rst_n) update_class != ClassNone);
  advertised_fits :
  assert property (@(posedge clk) Cfg.rx_p_headers < (1 << HeaderCreditWidth)
      && PostedDataUnits < (1 << DataCreditWidth) && Cfg.rx_np_headers < (1 << HeaderCreditWidth));
`endif

endmodule
