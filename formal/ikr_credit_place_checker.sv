// Credit place invariant of the receive side, per finite class and field
module ikr_credit_place_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    // storage behind the head register of the posted queue's length and release FIFOs
    parameter int unsigned PostedLengthStorage = (Cfg.rx_p_headers > 1) ? Cfg.rx_p_headers - 1 : 1,
    parameter int unsigned PostedLengthPointerWidth =
        (PostedLengthStorage > 1) ? $clog2(PostedLengthStorage) : 1,
    parameter int unsigned PostedReleaseStorage = 3,
    parameter int unsigned PostedReleasePointerWidth = 2,
    // the non-posted queue's RAM FIFO and the release FIFO behind it
    parameter int unsigned NonPostedPointerWidth =
        (Cfg.rx_np_headers > 1) ? $clog2(Cfg.rx_np_headers) : 1,
    parameter int unsigned NonPostedEntryWidth = $bits(ikr_order_pkg::ikr_rx_np_entry_t),
    parameter int unsigned NonPostedReleaseStorage = 3,
    parameter int unsigned NonPostedReleasePointerWidth = 2
) (
    input logic clk,
    input logic rst_n,

    // credit manager
    input ikr_credit_t [2:0] limit,
    input ikr_credit_t [2:0] sent,
    input ikr_credit_t [2:0] consumed,
    input ikr_credit_t advertised_posted,
    input ikr_credit_t advertised_non_posted,

    // the receive checker's consume and drop pulses, counted by the credit manager a cycle later
    input logic consume_valid,
    input ikr_class_e consume_class,
    input logic [DataCreditWidth-1:0] consume_data,
    input logic [HeaderWidth-1:0] consume_hdr,
    input logic drop_valid,
    input ikr_class_e drop_class,
    input logic [DataCreditWidth-1:0] drop_data,

    // receive checker stages, counted from the header's arrival, and output registers
    input logic checker_raw_valid,
    input ikr_class_e checker_raw_class,
    input logic [DataCreditWidth-1:0] checker_raw_data,
    input logic checker_decoded_valid,
    input ikr_class_e checker_decoded_class,
    input logic [DataCreditWidth-1:0] checker_decoded_data,
    input ikr_tlp_hdr_t checker_decoded_hdr,
    input logic checker_posted_held,
    input ikr_tlp_hdr_t checker_posted_hdr,
    input logic checker_non_posted_held,
    input ikr_tlp_hdr_t checker_non_posted_hdr,

    // receive posted queue, a TLP counts from its header push to its credit release, with the
    // lengths and released units that its two flop FIFOs hold
    input logic [$clog2(Cfg.rx_p_headers+1)-1:0] posted_length_count,
    input logic posted_length_head_valid,
    input logic [LengthWidth-1:0] posted_length_head,
    input logic [PostedLengthStorage-1:0][LengthWidth-1:0] posted_length_storage,
    input logic [PostedLengthPointerWidth-1:0] posted_length_read_pointer,
    input logic [PostedLengthPointerWidth-1:0] posted_length_write_pointer,
    input logic [2:0] posted_release_count,
    input logic posted_release_head_valid,
    input logic [DataCreditWidth-1:0] posted_release_head,
    input logic [PostedReleaseStorage-1:0][DataCreditWidth-1:0] posted_release_storage,
    input logic [PostedReleasePointerWidth-1:0] posted_release_read_pointer,
    input logic [PostedReleasePointerWidth-1:0] posted_release_write_pointer,

    // receive non-posted queue and its release FIFO, with the requests and released units they
    // hold: two head registers, a RAM read on its way to them and the RAM
    input logic [$clog2(Cfg.rx_np_headers+1)-1:0] non_posted_count,
    input logic [1:0] non_posted_head_count,
    input logic [NonPostedEntryWidth-1:0] non_posted_head_first,
    input logic [NonPostedEntryWidth-1:0] non_posted_head_second,
    input logic non_posted_read_in_flight,
    input logic [NonPostedEntryWidth-1:0] non_posted_read_data,
    input logic [$clog2(Cfg.rx_np_headers+1)-1:0] non_posted_ram_count,
    input logic [NonPostedPointerWidth-1:0] non_posted_ram_read_pointer,
    input logic [NonPostedPointerWidth-1:0] non_posted_ram_write_pointer,
    input logic [NonPostedEntryWidth-1:0] non_posted_ram[Cfg.rx_np_headers],
    input logic [2:0] non_posted_release_count,
    input logic non_posted_release_head_valid,
    input logic [DataCreditWidth-1:0] non_posted_release_head,
    input logic [NonPostedReleaseStorage-1:0][DataCreditWidth-1:0] non_posted_release_storage,
    input logic [NonPostedReleasePointerWidth-1:0] non_posted_release_read_pointer,
    input logic [NonPostedReleasePointerWidth-1:0] non_posted_release_write_pointer
);

  localparam int unsigned CountWidth = HeaderCreditWidth + 2;
  localparam int unsigned DataCountWidth = DataCreditWidth + 2;
  localparam int unsigned PaddingBytes = 48;

  typedef logic [HeaderCreditWidth-1:0] header_count_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [DataCreditWidth-1:0] data_units_t;
  typedef logic [DataCountWidth-1:0] data_count_t;

  localparam count_t PostedInitial = count_t'(Cfg.rx_p_headers);
  localparam count_t NonPostedInitial = count_t'(Cfg.rx_np_headers);

  // The posted buffer less 48 bytes a header, and one DW a non-posted header, in 16-byte units
  localparam data_count_t PostedDataInitial = data_count_t'(
      (Cfg.rx_p_payload_bytes - PaddingBytes * Cfg.rx_p_headers) / CreditUnitBytes);
  localparam data_count_t NonPostedDataInitial = data_count_t'(Cfg.rx_np_headers);

  // Data units of a header, ceil(bytes / 16) for a kind with payload
  function automatic data_units_t units_of_length(logic [LengthWidth-1:0] length);
    return data_units_t'(((LengthWidth + 2)'(length) + (LengthWidth + 2)'(3)) >> 2);
  endfunction

  function automatic data_units_t units_of_header(ikr_tlp_hdr_t header);
    return (header.kind inside {KindMemWrite, KindCfgWrite, KindCplData})
        ? units_of_length(header.length) : '0;
  endfunction

  // Bit 6 of the wire type marks a payload, and the length field is DW 0 bits 9:0
  function automatic data_units_t units_of_wire(logic [HeaderWidth-1:0] raw_header);
    return raw_header[HeaderWidth-2]
        ? units_of_length(raw_header[HeaderWidth-32+:LengthWidth]) : '0;
  endfunction

  function automatic ikr_class_e class_of_wire(logic [HeaderWidth-1:0] raw_header);
    unique case (raw_header[HeaderWidth-1-:8])
      TlpMwr32, TlpMwr64: return ClassPosted;
      TlpMrd32, TlpMrd64, TlpCfgRd, TlpCfgWr: return ClassNonPosted;
      TlpCpl, TlpCplD: return ClassCpl;
      default: return ClassNone;
    endcase
  endfunction

  // Pulses on their way to the credit manager
  logic posted_consume_pending;
  logic posted_drop_pending;
  logic non_posted_consume_pending;
  logic non_posted_drop_pending;
  logic posted_overflow_now;
  logic non_posted_overflow_now;
  logic posted_overflowed;
  logic non_posted_overflowed;
  logic posted_data_overflow_now;
  logic non_posted_data_overflow_now;
  logic posted_data_overflowed;
  logic non_posted_data_overflowed;

  assign posted_consume_pending = consume_valid && (consume_class == ClassPosted);
  assign posted_drop_pending = drop_valid && (drop_class == ClassPosted);
  assign non_posted_consume_pending = consume_valid && (consume_class == ClassNonPosted);
  assign non_posted_drop_pending = drop_valid && (drop_class == ClassNonPosted);

  // A partner that sends a header beyond the advertised limit voids the places of its class
  assign posted_overflow_now = posted_consume_pending
      && (sent[ClassPosted].header == consumed[ClassPosted].header);
  assign non_posted_overflow_now = non_posted_consume_pending
      && (sent[ClassNonPosted].header == consumed[ClassNonPosted].header);

  // Data places are void after either field overflowed
  assign posted_data_overflow_now = posted_overflow_now || (posted_consume_pending
      && (data_units_t'(sent[ClassPosted].data - consumed[ClassPosted].data) < consume_data));
  assign non_posted_data_overflow_now = non_posted_overflow_now || (non_posted_consume_pending
      && (data_units_t'(sent[ClassNonPosted].data - consumed[ClassNonPosted].data)
      < consume_data));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_overflowed <= 1'b0;
      non_posted_overflowed <= 1'b0;
      posted_data_overflowed <= 1'b0;
      non_posted_data_overflowed <= 1'b0;
    end else begin
      posted_overflowed <= posted_overflowed || posted_overflow_now;
      non_posted_overflowed <= non_posted_overflowed || non_posted_overflow_now;
      posted_data_overflowed <= posted_data_overflowed || posted_data_overflow_now;
      non_posted_data_overflowed <= non_posted_data_overflowed || non_posted_data_overflow_now;
    end
  end

  // Headers inside the receive checker, ahead of its routing stage
  count_t posted_staged;
  count_t non_posted_staged;

  assign posted_staged = count_t'(checker_raw_valid && (checker_raw_class == ClassPosted))
      + count_t'(checker_decoded_valid && (checker_decoded_class == ClassPosted));
  assign non_posted_staged = count_t'(checker_raw_valid && (checker_raw_class == ClassNonPosted))
      + count_t'(checker_decoded_valid && (checker_decoded_class == ClassNonPosted));

  // Places of the header credits
  count_t posted_advertised;
  count_t posted_unadvertised;
  count_t posted_held;
  count_t non_posted_advertised;
  count_t non_posted_unadvertised;
  count_t non_posted_held;

  assign posted_advertised = count_t'(header_count_t'(
      sent[ClassPosted].header - consumed[ClassPosted].header
      - HeaderCreditWidth'(posted_consume_pending)));
  assign posted_unadvertised = count_t'(header_count_t'(
      limit[ClassPosted].header - sent[ClassPosted].header
      + HeaderCreditWidth'(posted_drop_pending)));
  assign posted_held = posted_staged + count_t'(checker_posted_held) + count_t'(posted_length_count)
      + count_t'(posted_release_count);

  assign non_posted_advertised = count_t'(header_count_t'(
      sent[ClassNonPosted].header - consumed[ClassNonPosted].header
      - HeaderCreditWidth'(non_posted_consume_pending)));
  assign non_posted_unadvertised = count_t'(header_count_t'(
      limit[ClassNonPosted].header - sent[ClassNonPosted].header
      + HeaderCreditWidth'(non_posted_drop_pending)));
  assign non_posted_held = non_posted_staged + count_t'(checker_non_posted_held)
      + count_t'(non_posted_count)
      + count_t'(non_posted_release_count);

  // Storage index of the item offset places after a FIFO's read pointer
  function automatic int unsigned ring_position(int unsigned read_pointer, int unsigned offset,
                                                int unsigned depth);
    return (read_pointer + offset >= depth) ? read_pointer + offset - depth : read_pointer + offset;
  endfunction

  // Data units of every TLP in the posted queue, read from its FIFOs: the lengths of TLPs whose
  // slots are not all read, and the units waiting for release. The stored items of a FIFO follow
  // its head from the read pointer on, one fewer than its count.
  data_count_t posted_queued_data;

  always_comb begin
    int unsigned position;
    posted_queued_data = '0;
    if (posted_length_count != '0) begin
      posted_queued_data += data_count_t'(units_of_length(posted_length_head));
    end
    for (int unsigned offset = 0; offset < PostedLengthStorage; offset++) begin
      position = ring_position(32'(posted_length_read_pointer), offset, PostedLengthStorage);
      if (offset + 1 < 32'(posted_length_count)) begin
        posted_queued_data += data_count_t'(units_of_length(posted_length_storage[position]));
      end
    end
    if (posted_release_count != '0) begin
      posted_queued_data += data_count_t'(posted_release_head);
    end
    for (int unsigned offset = 0; offset < PostedReleaseStorage; offset++) begin
      position = ring_position(32'(posted_release_read_pointer), offset, PostedReleaseStorage);
      if (offset + 1 < 32'(posted_release_count)) begin
        posted_queued_data += data_count_t'(posted_release_storage[position]);
      end
    end
  end

  // Data units of every request in the non-posted queue, oldest first: the head registers, a RAM
  // read on its way to them and the RAM from its read pointer on, then the release FIFO
  localparam int unsigned NonPostedDepth = Cfg.rx_np_headers;

  function automatic data_units_t units_of_entry(logic [NonPostedEntryWidth-1:0] entry);
    ikr_order_pkg::ikr_rx_np_entry_t request;
    request = ikr_order_pkg::ikr_rx_np_entry_t'(entry);
    return units_of_header(request.hdr);
  endfunction

  data_count_t non_posted_queued_data;

  always_comb begin
    int unsigned position;
    non_posted_queued_data = '0;
    if (non_posted_head_count != '0) begin
      non_posted_queued_data += data_count_t'(units_of_entry(non_posted_head_first));
    end
    if (non_posted_head_count == 2'd2) begin
      non_posted_queued_data += data_count_t'(units_of_entry(non_posted_head_second));
    end
    if (non_posted_read_in_flight) begin
      non_posted_queued_data += data_count_t'(units_of_entry(non_posted_read_data));
    end
    for (int unsigned offset = 0; offset < NonPostedDepth; offset++) begin
      position = ring_position(32'(non_posted_ram_read_pointer), offset, NonPostedDepth);
      if (offset < 32'(non_posted_ram_count)) begin
        non_posted_queued_data += data_count_t'(units_of_entry(non_posted_ram[position]));
      end
    end
    if (non_posted_release_count != '0) begin
      non_posted_queued_data += data_count_t'(non_posted_release_head);
    end
    for (int unsigned offset = 0; offset < NonPostedReleaseStorage; offset++) begin
      position = ring_position(32'(non_posted_release_read_pointer), offset,
                               NonPostedReleaseStorage);
      if (offset + 1 < 32'(non_posted_release_count)) begin
        non_posted_queued_data += data_count_t'(non_posted_release_storage[position]);
      end
    end
  end

  // Induction helpers: a flop FIFO's head is valid exactly when it holds an item and its stored
  // items run from the read pointer to the write pointer, and the RAM FIFO's count is that of
  // its head registers, its RAM read and its RAM
  function automatic logic fifo_consistent(logic head_valid, int unsigned read_pointer,
                                           int unsigned write_pointer, int unsigned count,
                                           int unsigned storage);
    int unsigned expected_write;
    expected_write = read_pointer + ((count == 0) ? 0 : count - 1);
    if (expected_write >= storage) begin
      expected_write -= storage;
    end
    return (head_valid == (count != 0)) && (count <= storage + 1) && (read_pointer < storage)
        && (write_pointer == expected_write);
  endfunction

  logic non_posted_ram_consistent;

  always_comb begin
    int unsigned expected_write;
    expected_write = 32'(non_posted_ram_read_pointer) + 32'(non_posted_ram_count);
    if (expected_write >= NonPostedDepth) begin
      expected_write -= NonPostedDepth;
    end
    non_posted_ram_consistent = (32'(non_posted_count) == 32'(non_posted_ram_count)
        + 32'(non_posted_read_in_flight) + 32'(non_posted_head_count))
        && (non_posted_head_count <= 2'd2)
        && (!non_posted_read_in_flight || (non_posted_head_count <= 2'd1))
        && (32'(non_posted_count) <= NonPostedDepth)
        && (32'(non_posted_ram_read_pointer) < NonPostedDepth)
        && (32'(non_posted_ram_write_pointer) == expected_write);
  end

  // Places of the data credits
  data_count_t posted_data_advertised;
  data_count_t posted_data_unadvertised;
  data_count_t posted_data_held;
  data_count_t non_posted_data_advertised;
  data_count_t non_posted_data_unadvertised;
  data_count_t non_posted_data_held;

  assign posted_data_advertised = data_count_t'(data_units_t'(
      sent[ClassPosted].data - consumed[ClassPosted].data
      - (posted_consume_pending ? consume_data : '0)));
  assign posted_data_unadvertised = data_count_t'(data_units_t'(
      limit[ClassPosted].data - sent[ClassPosted].data
      + (posted_drop_pending ? drop_data : '0)));
  assign posted_data_held = data_count_t'(
      (checker_raw_valid && (checker_raw_class == ClassPosted)) ? checker_raw_data : '0)
      + data_count_t'((checker_decoded_valid && (checker_decoded_class == ClassPosted))
      ? checker_decoded_data : '0)
      + data_count_t'(checker_posted_held ? units_of_length(checker_posted_hdr.length) : '0)
      + posted_queued_data;

  assign non_posted_data_advertised = data_count_t'(data_units_t'(
      sent[ClassNonPosted].data - consumed[ClassNonPosted].data
      - (non_posted_consume_pending ? consume_data : '0)));
  assign non_posted_data_unadvertised = data_count_t'(data_units_t'(
      limit[ClassNonPosted].data - sent[ClassNonPosted].data
      + (non_posted_drop_pending ? drop_data : '0)));
  assign non_posted_data_held = data_count_t'(
      (checker_raw_valid && (checker_raw_class == ClassNonPosted)) ? checker_raw_data : '0)
      + data_count_t'((checker_decoded_valid && (checker_decoded_class == ClassNonPosted))
      ? checker_decoded_data : '0)
      + data_count_t'(checker_non_posted_held ? units_of_header(checker_non_posted_hdr) : '0)
      + non_posted_queued_data;

  // Properties
  posted_places_conserved :
  assert property (@(posedge clk) !rst_n || posted_overflowed || posted_overflow_now
      || (posted_advertised + posted_unadvertised + posted_held == PostedInitial));
  non_posted_places_conserved :
  assert property (@(posedge clk) !rst_n || non_posted_overflowed || non_posted_overflow_now
      || (non_posted_advertised + non_posted_unadvertised + non_posted_held == NonPostedInitial));

  advertised_data_rule :
  assert property (@(posedge clk) !rst_n
      || (data_count_t'(advertised_posted.data) == PostedDataInitial
      && data_count_t'(advertised_non_posted.data) == NonPostedDataInitial));
  charge_of_header :
  assert property (@(posedge clk) !rst_n || !checker_raw_valid
      || ((checker_raw_class == class_of_wire(consume_hdr))
      && (checker_raw_data == units_of_wire(consume_hdr))));
  decoded_charge_of_header :
  assert property (@(posedge clk) !rst_n || !checker_decoded_valid
      || ((checker_decoded_class != ClassPosted)
      || (checker_decoded_data == units_of_length(checker_decoded_hdr.length)))
      && ((checker_decoded_class != ClassNonPosted)
      || (checker_decoded_data == units_of_header(checker_decoded_hdr))));
  posted_data_places_conserved :
  assert property (@(posedge clk) !rst_n || posted_overflowed || posted_data_overflowed
      || posted_data_overflow_now
      || (posted_data_advertised + posted_data_unadvertised + posted_data_held
      == PostedDataInitial));
  non_posted_data_places_conserved :
  assert property (@(posedge clk) !rst_n || non_posted_overflowed || non_posted_data_overflowed
      || non_posted_data_overflow_now
      || (non_posted_data_advertised + non_posted_data_unadvertised + non_posted_data_held
      == NonPostedDataInitial));
  queue_fifos_consistent :
  assert property (@(posedge clk) !rst_n
      || (fifo_consistent(posted_length_head_valid, 32'(posted_length_read_pointer),
      32'(posted_length_write_pointer), 32'(posted_length_count), PostedLengthStorage)
      && fifo_consistent(posted_release_head_valid, 32'(posted_release_read_pointer),
      32'(posted_release_write_pointer), 32'(posted_release_count), PostedReleaseStorage)
      && fifo_consistent(non_posted_release_head_valid, 32'(non_posted_release_read_pointer),
      32'(non_posted_release_write_pointer), 32'(non_posted_release_count),
      NonPostedReleaseStorage)
      && non_posted_ram_consistent));

  posted_queue_full :
  cover property (@(posedge clk) rst_n && !posted_overflowed && (posted_held == PostedInitial));
  non_posted_queue_full :
  cover property (@(posedge clk) rst_n && !non_posted_overflowed && (non_posted_held == NonPostedInitial));
  posted_release_waiting :
  cover property (@(posedge clk) rst_n && !posted_overflowed && (posted_release_count != '0));
  non_posted_release_waiting :
  cover property (@(posedge clk) rst_n && !non_posted_overflowed
      && (non_posted_release_count != '0));
  posted_data_all_held :
  cover property (@(posedge clk) rst_n && !posted_data_overflowed
      && (posted_data_held == PostedDataInitial));
  non_posted_data_staged :
  cover property (@(posedge clk) rst_n && !non_posted_data_overflowed
      && (non_posted_data_held != '0));

endmodule
