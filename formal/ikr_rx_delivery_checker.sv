// TLP starts and ends counted from the unpacker through the receive checker to its outputs
module ikr_rx_delivery_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    // The proof takes the unpacker's stream as given, the simulator checks it
    parameter bit AssumeStream = 1'b0,
    // Counts are compared modulo 2^CountWidth, far above the few TLPs in flight
    parameter int unsigned CountWidth = 8,
    // TLPs whose header and end are still apart, at most Depth - 1
    parameter int unsigned Depth = 8
) (
    input logic clk,
    input logic rst_n,

    // from the unpacker
    input logic tlp_hdr_valid,
    input logic tlp_hdr_ready,
    input logic [HeaderWidth-1:0] tlp_hdr,
    input logic tlp_beat_valid,
    input logic tlp_beat_ready,
    input ikr_wide_beat_t tlp_beat,

    // checker stages
    input logic raw_valid,
    input logic decoded_valid,
    input logic decoded_advance,
    input logic decoded_payload,
    input logic [2:0] target,
    input logic beat_pop,
    input logic beat_last,

    // to the queues, the tag tracker and the UR responder
    input logic rx_p_hdr_valid,
    input logic rx_p_hdr_ready,
    input logic rx_p_beat_valid,
    input logic rx_p_beat_ready,
    input ikr_wide_beat_t rx_p_beat,
    input logic rx_np_valid,
    input logic rx_np_ready,
    input logic cpl_hdr_valid,
    input logic cpl_hdr_ready,
    input logic cpl_beat_valid,
    input logic cpl_beat_ready,
    input ikr_wide_beat_t cpl_beat,
    input logic ur_valid,
    input logic ur_ready
);

  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned BytesWidth = 13;
  localparam logic [2:0] TargetDrop = 3'd0;
  localparam logic [2:0] TargetPosted = 3'd1;
  localparam logic [2:0] TargetNonPosted = 3'd2;
  localparam logic [2:0] TargetCompletion = 3'd3;
  localparam logic [2:0] TargetUnsupported = 3'd4;

  // Ends wait in the checker's route queue of four, so eight shadow entries are plenty
  localparam int unsigned EndDepth = 8;
  localparam int unsigned EndIndexWidth = $clog2(EndDepth);

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BytesWidth-1:0] bytes_t;
  typedef logic [IndexWidth:0] level_t;

  logic   hdr_in;
  logic   beat_in;
  logic   payload_start;
  bytes_t payload_bytes;

  assign hdr_in = tlp_hdr_valid && tlp_hdr_ready;
  assign beat_in = tlp_beat_valid && tlp_beat_ready;
  assign payload_start = hdr_in && tlp_hdr[HeaderWidth-2];
  assign payload_bytes = (tlp_hdr[HeaderWidth-23:HeaderWidth-32] == '0) ? bytes_t'(4096)
      : bytes_t'({tlp_hdr[HeaderWidth-23:HeaderWidth-32], 2'b00});

  // ---------------------------------------------------------------------------
  // Unpacker stream: the k-th payload header owns the k-th run of beats up to a last beat
  // ---------------------------------------------------------------------------
  bytes_t [Depth-1:0] header_bytes;
  bytes_t [Depth-1:0] run_bytes;
  logic [IndexWidth-1:0] header_write;
  logic [IndexWidth-1:0] header_read;
  level_t header_level;
  logic [IndexWidth-1:0] run_write;
  logic [IndexWidth-1:0] run_read;
  level_t run_level;
  bytes_t run_sum;
  logic pair;

  assign pair = (header_level != '0) && (run_level != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_bytes <= '0;
      run_bytes <= '0;
      header_write <= '0;
      header_read <= '0;
      header_level <= '0;
      run_write <= '0;
      run_read <= '0;
      run_level <= '0;
      run_sum <= '0;
    end else begin
      if (payload_start) begin
        header_bytes[header_write] <= payload_bytes;
        header_write <= header_write + 1'b1;
      end
      if (beat_in) begin
        run_sum <= tlp_beat.last ? '0 : run_sum + bytes_t'(tlp_beat.bytes);
        if (tlp_beat.last) begin
          run_bytes[run_write] <= run_sum + bytes_t'(tlp_beat.bytes);
          run_write <= run_write + 1'b1;
        end
      end
      if (pair) begin
        header_read <= header_read + 1'b1;
        run_read <= run_read + 1'b1;
      end
      header_level <= header_level + level_t'(payload_start) - level_t'(pair);
      run_level <= run_level + level_t'(beat_in && tlp_beat.last) - level_t'(pair);
    end
  end

  logic stream_ok;

  assign stream_ok = (header_level <= level_t'(Depth - 1)) && (run_level <= level_t'(Depth - 1))
      && (!pair || (header_bytes[header_read] == run_bytes[run_read]));

  if (AssumeStream) begin : g_assume_stream
    always_comb begin
      if (rst_n) begin
        assume (stream_ok);
      end
    end
  end else begin : g_check_stream
    stream_runs_match_headers :
    assert property (@(posedge clk) !rst_n || stream_ok);
  end

  // ---------------------------------------------------------------------------
  // Headers: in = advanced + in the two stages, and each output register holds what it was
  // given and has not handed on
  // ---------------------------------------------------------------------------
  count_t headers_in;
  count_t headers_advanced;
  count_t [4:0] routed;
  count_t [4:0] handed;
  logic [4:0] handshake;
  logic [4:0] held;

  assign handshake = {
    ur_valid && ur_ready,
    cpl_hdr_valid && cpl_hdr_ready,
    rx_np_valid && rx_np_ready,
    rx_p_hdr_valid && rx_p_hdr_ready,
    1'b0
  };
  assign held = {ur_valid, cpl_hdr_valid, rx_np_valid, rx_p_hdr_valid, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headers_in <= '0;
      headers_advanced <= '0;
      routed <= '0;
      handed <= '0;
    end else begin
      headers_in <= headers_in + count_t'(hdr_in);
      headers_advanced <= headers_advanced + count_t'(decoded_advance);
      for (int unsigned index = 0; index < 5; index++) begin
        routed[index] <= routed[index] + count_t'(decoded_advance && (target == 3'(index)));
        handed[index] <= handed[index] + count_t'(handshake[index]);
      end
    end
  end

  logic outputs_ok;

  always_comb begin
    outputs_ok = 1'b1;
    for (int unsigned index = 1; index < 5; index++) begin
      outputs_ok = outputs_ok && (count_t'(routed[index] - handed[index]) == count_t'(held[index]));
    end
  end

  // ---------------------------------------------------------------------------
  // Ends: every payload TLP advanced owns one end, which leaves on its header's route
  // ---------------------------------------------------------------------------
  logic [EndDepth-1:0][2:0] end_route;
  logic [EndIndexWidth-1:0] end_write;
  logic [EndIndexWidth-1:0] end_read;
  logic [EndIndexWidth:0] end_level;
  logic end_push;
  logic end_pop;
  logic end_posted;
  logic end_completion;

  assign end_push = decoded_advance && decoded_payload;
  assign end_pop = beat_pop && beat_last;
  assign end_posted = rx_p_beat_valid && rx_p_beat_ready && rx_p_beat.last;
  assign end_completion = cpl_beat_valid && cpl_beat_ready && cpl_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_route <= '0;
      end_write <= '0;
      end_read  <= '0;
      end_level <= '0;
    end else begin
      if (end_push) begin
        end_route[end_write] <= target;
        end_write <= end_write + 1'b1;
      end
      if (end_pop) begin
        end_read <= end_read + 1'b1;
      end
      end_level <= end_level + (EndIndexWidth + 1)'(end_push) - (EndIndexWidth + 1)'(end_pop);
    end
  end

  logic [2:0] head_route;
  logic end_routed;

  assign head_route = end_route[end_read];
  assign end_routed = (head_route == TargetPosted) ? (end_posted && !end_completion)
      : (head_route == TargetCompletion) ? (end_completion && !end_posted)
      : (!end_posted && !end_completion);

  // Properties
  headers_conserved :
  assert property (@(posedge clk) !rst_n
      || (count_t'(headers_in - headers_advanced) == count_t'(raw_valid) + count_t'(decoded_valid)));
  outputs_conserved :
  assert property (@(posedge clk) !rst_n || outputs_ok);
  end_has_start :
  assert property (@(posedge clk) !rst_n || !end_pop || (end_level != '0));
  end_on_route :
  assert property (@(posedge clk) !rst_n || !end_pop || end_routed);
  no_stray_end :
  assert property (@(posedge clk) !rst_n || end_pop || (!end_posted && !end_completion));
  ends_pending_bounded :
  assert property (@(posedge clk) !rst_n || (end_level <= (EndIndexWidth + 1)'(EndDepth - 1)));

  posted_end_delivered :
  cover property (@(posedge clk) rst_n && end_pop && end_posted);
  dropped_end :
  cover property (@(posedge clk) rst_n && end_pop && (head_route == TargetDrop));

endmodule
