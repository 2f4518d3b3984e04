// One link core: transaction layer, flit layer and link control of one link.
// The datapath units share one port reset, which the global reset, the software soft reset, the
// containment release and the top's hold all assert. The error unit stays on the global reset so
// that status, counters and the header log survive a release, and it runs on error_clk, which the
// top never gates, so that software can clear, mask and read it while the core's own clock is
// stopped. A port has two of these, the x8 core and the x4 core, whose configuration leaves lanes
// 4 to 7 out.
module ikr_port
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    parameter type axi_req_t = ikr_axi_req_t,
    parameter type axi_resp_t = ikr_axi_resp_t
) (
    input logic clk,
    input logic error_clk,
    input logic rst_n,
    input logic reset_hold,
    input ikr_lane_mask_t lanes_present,

    // Register file
    input  ikr_port_control_t control,
    output ikr_port_status_t  status,
    output logic              irq,

    // Host bridge, outbound requests
    input  logic                            host_p_hdr_valid,
    output logic                            host_p_hdr_ready,
    input  ikr_tlp_hdr_t                    host_p_hdr,
    input  logic                            host_p_beat_valid,
    output logic                            host_p_beat_ready,
    input  ikr_beat_t                       host_p_beat,
    input  logic                            host_np_valid,
    output logic                            host_np_ready,
    input  ikr_tlp_hdr_t                    host_np_hdr,
    input  logic             [        31:0] host_np_data,
    input  logic                            tag_request_valid,
    output logic                            tag_request_ready,
    input  ikr_tag_request_t                tag_request,
    output logic             [TagWidth-1:0] tag_grant,
    output logic                            host_return_valid,
    input  logic                            host_return_ready,
    output ikr_host_return_t                host_return,

    // Host bridge, port state
    output logic port_available,
    output logic port_contained,
    output logic port_in_reset,
    input  logic host_idle,
    input  logic host_admission_timeout,

    // DMA master
    output axi_req_t  dma_req,
    input  axi_resp_t dma_resp,

    // PIPE
    output ikr_link_pipe_tx_t pipe_tx,
    input  ikr_link_pipe_rx_t pipe_rx
);

  localparam int unsigned ReportCount = 7;
  localparam int unsigned ReportReceiver = 0;
  localparam int unsigned ReportReplay = 1;
  localparam int unsigned ReportLink = 2;
  localparam int unsigned ReportCredit = 3;
  localparam int unsigned ReportChecker = 4;
  localparam int unsigned ReportTracker = 5;
  localparam int unsigned ReportHost = 6;

  // ---------------------------------------------------------------------------
  // Port reset and microsecond tick
  // ---------------------------------------------------------------------------
  logic port_rst_n;
  logic release_reset;
  logic tick_us;

  ikr_reset_sync u_port_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .hold     (control.soft_reset || release_reset || reset_hold),
      .rst_n_out(port_rst_n)
  );

  ikr_tick #(
      .Period(CyclesPerMicrosecond)
  ) u_tick (
      .clk  (clk),
      .rst_n(rst_n),
      .tick (tick_us)
  );

  // ---------------------------------------------------------------------------
  // Wires between units
  // ---------------------------------------------------------------------------
  // link state
  ikr_link_state_e link_state;
  ikr_link_state_e reported_state;
  logic link_up;
  logic tlp_enable;
  logic link_trained;
  logic link_in_service;
  logic recovery_exit;
  logic contained;

  // arbiter to packer
  logic tx_tlp_hdr_valid;
  logic tx_tlp_hdr_ready;
  ikr_tlp_hdr_t tx_tlp_hdr;
  logic tx_tlp_beat_valid;
  logic tx_tlp_beat_ready;
  ikr_beat_t tx_tlp_beat;

  // packer and replay engine
  logic replay_write_valid;
  logic [SeqWidth-1:0] replay_write_sequence;
  logic [1:0] replay_write_index;
  logic [BeatWidth-1:0] replay_write_data;
  logic resend_valid;
  logic resend_ready;
  logic [SeqWidth-1:0] resend_sequence;
  logic [1:0] resend_index;
  logic [BeatWidth-1:0] resend_data;
  logic [SeqWidth-1:0] next_sequence;
  logic window_full;
  logic new_flit_sent;
  logic [SeqWidth-1:0] control_ack;
  ikr_nak_kind_e control_nak_kind;
  logic [NakOffsetWidth-1:0] control_nak_offset;
  logic nak_sent;

  // credit updates on the wire
  ikr_class_e update_class;
  ikr_credit_t update_credit;
  logic update_sent;

  // lane unit
  logic lane_test_start;
  logic lane_test_active;
  logic long_request;
  logic lane_test_done;
  logic lane_test_failed;
  logic long_test;
  ikr_lane_choice_t choice;
  logic lt1_seen;
  logic lanes_some_lost;
  logic lanes_all_lost;
  logic lane_marked;
  logic repair_due;
  ikr_width_e old_width;
  logic beat_strobe;
  logic strobe_first;
  logic [BeatWidth-1:0] tx_beat;
  logic tx_beat_valid;
  logic tx_beat_start;
  logic [BeatWidth-1:0] rx_beat;
  logic rx_beat_valid;
  logic rx_beat_start;
  ikr_fec_fix_t fec_fix;

  // training
  logic transmit_enable;
  logic training_enable;
  ikr_training_set_t training_set_tx;
  logic training_sent;
  logic training_started;
  logic training_valid;
  ikr_training_set_t training_set_rx;
  logic packer_busy;
  logic lane_busy;
  logic transmit_idle;

  // receiver to replay engine
  logic flit_valid;
  logic flit_half;
  logic [WideWidth-1:0] flit_data;
  ikr_link_control_t flit_control;
  logic flit_good;
  logic hold_available;
  logic hold_read_enable;
  logic hold_read_half;
  logic [WideWidth-1:0] hold_read_data;
  logic hold_release;

  // unpacker to checker
  logic rx_tlp_hdr_valid;
  logic rx_tlp_hdr_ready;
  logic [HeaderWidth-1:0] rx_tlp_hdr;
  logic rx_tlp_beat_valid;
  logic rx_tlp_beat_ready;
  ikr_wide_beat_t rx_tlp_beat;

  // checker to queues, tracker and credit manager
  logic rx_p_hdr_valid;
  logic rx_p_hdr_ready;
  ikr_tlp_hdr_t rx_p_hdr;
  logic rx_p_beat_valid;
  logic rx_p_beat_ready;
  ikr_wide_beat_t rx_p_beat;
  logic rx_np_valid;
  logic rx_np_ready;
  ikr_tlp_hdr_t rx_np_hdr;
  ikr_stamp_t rx_np_stamp;
  logic rx_cpl_hdr_valid;
  logic rx_cpl_hdr_ready;
  ikr_tlp_hdr_t rx_cpl_hdr;
  ikr_stamp_t rx_cpl_stamp;
  logic rx_cpl_beat_valid;
  logic rx_cpl_beat_ready;
  ikr_wide_beat_t rx_cpl_beat;
  logic ur_valid;
  logic ur_ready;
  ikr_tlp_hdr_t ur_hdr;
  logic rx_consume_valid;
  ikr_class_e rx_consume_class;
  logic [DataCreditWidth-1:0] rx_consume_data;
  logic [HeaderWidth-1:0] rx_consume_hdr;
  logic rx_drop_valid;
  ikr_class_e rx_drop_class;
  logic [DataCreditWidth-1:0] rx_drop_data;

  // queues and credit manager
  ikr_credit_t [2:0] tx_credit_room;
  logic [2:0] tx_header_infinite;
  logic [2:0] tx_data_infinite;
  logic tx_consume_valid;
  ikr_class_e tx_consume_class;
  logic [DataCreditWidth-1:0] tx_consume_data;
  logic [2:0] tx_class_waiting;
  logic rx_release_valid;
  ikr_class_e rx_release_class;
  logic [DataCreditWidth-1:0] rx_release_data;
  ikr_credit_t advertised_posted;
  ikr_credit_t advertised_non_posted;
  ikr_credit_t advertised_completion;
  logic partner_credit_valid;
  ikr_credit_t partner_posted;
  ikr_credit_t partner_non_posted;
  ikr_credit_t partner_completion;

  // queues and master bridge
  logic dma_p_hdr_valid;
  logic dma_p_hdr_ready;
  ikr_tlp_hdr_t dma_p_hdr;
  logic dma_p_beat_valid;
  logic dma_p_beat_ready;
  ikr_beat_t dma_p_beat;
  logic dma_np_valid;
  logic dma_np_ready;
  ikr_tlp_hdr_t dma_np_hdr;
  ikr_stamp_t dma_np_stamp;
  logic cpl_reserve_valid;
  logic cpl_reserve_ready;
  logic [$clog2(MaxPayloadBytes/BeatBytes):0] cpl_reserve_beats;
  logic cpl_hdr_valid;
  logic cpl_hdr_ready;
  ikr_tlp_hdr_t cpl_hdr;
  logic cpl_beat_valid;
  logic cpl_beat_ready;
  ikr_beat_t cpl_beat;
  logic [StampWidth-1:0] b_count_total;
  logic [BucketCount-1:0][StampWidth-1:0] b_count_bucket;
  logic master_idle;
  logic tracker_idle;
  logic [31:0] posted_dropped;

  // error reports
  ikr_error_report_t [ReportCount-1:0] reports;

  assign reports[ReportHost] = '{
          events: ErrorCount'(host_admission_timeout) << ErrAdmissionTimeout,
          header_valid: 1'b0,
          header: '0
      };

  // ---------------------------------------------------------------------------
  // Transaction layer
  // ---------------------------------------------------------------------------
  ikr_order_queues #(
      .Cfg(Cfg)
  ) u_order_queues (
      .clk               (clk),
      .rst_n             (port_rst_n),
      .link_up           (link_up),
      .tlp_enable        (tlp_enable),
      .contained         (contained),
      .posted_dropped    (posted_dropped),
      .host_p_hdr_valid  (host_p_hdr_valid),
      .host_p_hdr_ready  (host_p_hdr_ready),
      .host_p_hdr        (host_p_hdr),
      .host_p_beat_valid (host_p_beat_valid),
      .host_p_beat_ready (host_p_beat_ready),
      .host_p_beat       (host_p_beat),
      .host_np_valid     (host_np_valid),
      .host_np_ready     (host_np_ready),
      .host_np_hdr       (host_np_hdr),
      .host_np_data      (host_np_data),
      .cpl_reserve_valid (cpl_reserve_valid),
      .cpl_reserve_ready (cpl_reserve_ready),
      .cpl_reserve_beats (cpl_reserve_beats),
      .cpl_hdr_valid     (cpl_hdr_valid),
      .cpl_hdr_ready     (cpl_hdr_ready),
      .cpl_hdr           (cpl_hdr),
      .cpl_beat_valid    (cpl_beat_valid),
      .cpl_beat_ready    (cpl_beat_ready),
      .cpl_beat          (cpl_beat),
      .ur_valid          (ur_valid),
      .ur_ready          (ur_ready),
      .ur_hdr            (ur_hdr),
      .tx_tlp_hdr_valid  (tx_tlp_hdr_valid),
      .tx_tlp_hdr_ready  (tx_tlp_hdr_ready),
      .tx_tlp_hdr        (tx_tlp_hdr),
      .tx_tlp_beat_valid (tx_tlp_beat_valid),
      .tx_tlp_beat_ready (tx_tlp_beat_ready),
      .tx_tlp_beat       (tx_tlp_beat),
      .tx_credit_room    (tx_credit_room),
      .tx_header_infinite(tx_header_infinite),
      .tx_data_infinite  (tx_data_infinite),
      .tx_consume_valid  (tx_consume_valid),
      .tx_consume_class  (tx_consume_class),
      .tx_consume_data   (tx_consume_data),
      .tx_class_waiting  (tx_class_waiting),
      .rx_p_hdr_valid    (rx_p_hdr_valid),
      .rx_p_hdr_ready    (rx_p_hdr_ready),
      .rx_p_hdr          (rx_p_hdr),
      .rx_p_beat_valid   (rx_p_beat_valid),
      .rx_p_beat_ready   (rx_p_beat_ready),
      .rx_p_beat         (rx_p_beat),
      .rx_np_valid       (rx_np_valid),
      .rx_np_ready       (rx_np_ready),
      .rx_np_hdr         (rx_np_hdr),
      .rx_np_stamp       (rx_np_stamp),
      .dma_p_hdr_valid   (dma_p_hdr_valid),
      .dma_p_hdr_ready   (dma_p_hdr_ready),
      .dma_p_hdr         (dma_p_hdr),
      .dma_p_beat_valid  (dma_p_beat_valid),
      .dma_p_beat_ready  (dma_p_beat_ready),
      .dma_p_beat        (dma_p_beat),
      .dma_np_valid      (dma_np_valid),
      .dma_np_ready      (dma_np_ready),
      .dma_np_hdr        (dma_np_hdr),
      .dma_np_stamp      (dma_np_stamp),
      .rx_release_valid  (rx_release_valid),
      .rx_release_class  (rx_release_class),
      .rx_release_data   (rx_release_data)
  );

  ikr_axi_master_bridge #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_master_bridge (
      .clk              (clk),
      .rst_n            (port_rst_n),
      .control          (control),
      .contained        (contained),
      .axi_req          (dma_req),
      .axi_resp         (dma_resp),
      .dma_p_hdr_valid  (dma_p_hdr_valid),
      .dma_p_hdr_ready  (dma_p_hdr_ready),
      .dma_p_hdr        (dma_p_hdr),
      .dma_p_beat_valid (dma_p_beat_valid),
      .dma_p_beat_ready (dma_p_beat_ready),
      .dma_p_beat       (dma_p_beat),
      .dma_np_valid     (dma_np_valid),
      .dma_np_ready     (dma_np_ready),
      .dma_np_hdr       (dma_np_hdr),
      .dma_np_stamp     (dma_np_stamp),
      .cpl_reserve_valid(cpl_reserve_valid),
      .cpl_reserve_ready(cpl_reserve_ready),
      .cpl_reserve_beats(cpl_reserve_beats),
      .cpl_hdr_valid    (cpl_hdr_valid),
      .cpl_hdr_ready    (cpl_hdr_ready),
      .cpl_hdr          (cpl_hdr),
      .cpl_beat_valid   (cpl_beat_valid),
      .cpl_beat_ready   (cpl_beat_ready),
      .cpl_beat         (cpl_beat),
      .b_count_total    (b_count_total),
      .b_count_bucket   (b_count_bucket),
      .idle             (master_idle)
  );

  ikr_tag_tracker #(
      .Cfg(Cfg)
  ) u_tag_tracker (
      .clk              (clk),
      .rst_n            (port_rst_n),
      .control          (control),
      .tick_us          (tick_us),
      .contained        (contained || !link_in_service),
      .tag_request_valid(tag_request_valid),
      .tag_request_ready(tag_request_ready),
      .tag_request      (tag_request),
      .tag_grant        (tag_grant),
      .cpl_hdr_valid    (rx_cpl_hdr_valid),
      .cpl_hdr_ready    (rx_cpl_hdr_ready),
      .cpl_hdr          (rx_cpl_hdr),
      .cpl_stamp        (rx_cpl_stamp),
      .cpl_beat_valid   (rx_cpl_beat_valid),
      .cpl_beat_ready   (rx_cpl_beat_ready),
      .cpl_beat         (rx_cpl_beat),
      .b_count_total    (b_count_total),
      .b_count_bucket   (b_count_bucket),
      .host_return_valid(host_return_valid),
      .host_return_ready(host_return_ready),
      .host_return      (host_return),
      .idle             (tracker_idle),
      .report           (reports[ReportTracker])
  );

  ikr_rx_checker #(
      .Cfg(Cfg)
  ) u_rx_checker (
      .clk             (clk),
      .rst_n           (port_rst_n),
      .control         (control),
      .contained       (contained),
      .tlp_hdr_valid   (rx_tlp_hdr_valid),
      .tlp_hdr_ready   (rx_tlp_hdr_ready),
      .tlp_hdr         (rx_tlp_hdr),
      .tlp_beat_valid  (rx_tlp_beat_valid),
      .tlp_beat_ready  (rx_tlp_beat_ready),
      .tlp_beat        (rx_tlp_beat),
      .rx_p_hdr_valid  (rx_p_hdr_valid),
      .rx_p_hdr_ready  (rx_p_hdr_ready),
      .rx_p_hdr        (rx_p_hdr),
      .rx_p_beat_valid (rx_p_beat_valid),
      .rx_p_beat_ready (rx_p_beat_ready),
      .rx_p_beat       (rx_p_beat),
      .rx_np_valid     (rx_np_valid),
      .rx_np_ready     (rx_np_ready),
      .rx_np_hdr       (rx_np_hdr),
      .rx_np_stamp     (rx_np_stamp),
      .cpl_hdr_valid   (rx_cpl_hdr_valid),
      .cpl_hdr_ready   (rx_cpl_hdr_ready),
      .cpl_hdr         (rx_cpl_hdr),
      .cpl_stamp       (rx_cpl_stamp),
      .cpl_beat_valid  (rx_cpl_beat_valid),
      .cpl_beat_ready  (rx_cpl_beat_ready),
      .cpl_beat        (rx_cpl_beat),
      .ur_valid        (ur_valid),
      .ur_ready        (ur_ready),
      .ur_hdr          (ur_hdr),
      .rx_consume_valid(rx_consume_valid),
      .rx_consume_class(rx_consume_class),
      .rx_consume_data (rx_consume_data),
      .rx_consume_hdr  (rx_consume_hdr),
      .rx_drop_valid   (rx_drop_valid),
      .rx_drop_class   (rx_drop_class),
      .rx_drop_data    (rx_drop_data),
      .report          (reports[ReportChecker])
  );

  ikr_credit_manager #(
      .Cfg(Cfg)
  ) u_credit_manager (
      .clk                  (clk),
      .rst_n                (port_rst_n),
      .control              (control),
      .tick_us              (tick_us),
      .link_up              (link_up),
      .partner_credit_valid (partner_credit_valid),
      .partner_posted       (partner_posted),
      .partner_non_posted   (partner_non_posted),
      .partner_completion   (partner_completion),
      .advertised_posted    (advertised_posted),
      .advertised_non_posted(advertised_non_posted),
      .advertised_completion(advertised_completion),
      .flit_valid           (flit_valid),
      .flit_half            (flit_half),
      .flit_good            (flit_good),
      .flit_control         (flit_control),
      .tx_credit_room       (tx_credit_room),
      .tx_header_infinite   (tx_header_infinite),
      .tx_data_infinite     (tx_data_infinite),
      .tx_consume_valid     (tx_consume_valid),
      .tx_consume_class     (tx_consume_class),
      .tx_consume_data      (tx_consume_data),
      .tx_class_waiting     (tx_class_waiting),
      .window_full          (window_full),
      .rx_consume_valid     (rx_consume_valid),
      .rx_consume_class     (rx_consume_class),
      .rx_consume_data      (rx_consume_data),
      .rx_consume_hdr       (rx_consume_hdr),
      .rx_release_valid     (rx_release_valid),
      .rx_release_class     (rx_release_class),
      .rx_release_data      (rx_release_data),
      .rx_drop_valid        (rx_drop_valid),
      .rx_drop_class        (rx_drop_class),
      .rx_drop_data         (rx_drop_data),
      .update_class         (update_class),
      .update_credit        (update_credit),
      .update_sent          (update_sent),
      .report               (reports[ReportCredit])
  );

  // ---------------------------------------------------------------------------
  // Flit layer
  // ---------------------------------------------------------------------------
  ikr_flit_packer #(
      .Cfg(Cfg)
  ) u_flit_packer (
      .clk                  (clk),
      .rst_n                (port_rst_n),
      .tlp_hdr_valid        (tx_tlp_hdr_valid),
      .tlp_hdr_ready        (tx_tlp_hdr_ready),
      .tlp_hdr              (tx_tlp_hdr),
      .tlp_beat_valid       (tx_tlp_beat_valid),
      .tlp_beat_ready       (tx_tlp_beat_ready),
      .tlp_beat             (tx_tlp_beat),
      .replay_write_valid   (replay_write_valid),
      .replay_write_sequence(replay_write_sequence),
      .replay_write_index   (replay_write_index),
      .replay_write_data    (replay_write_data),
      .resend_valid         (resend_valid),
      .resend_ready         (resend_ready),
      .resend_sequence      (resend_sequence),
      .resend_index         (resend_index),
      .resend_data          (resend_data),
      .next_sequence        (next_sequence),
      .window_full          (window_full),
      .new_flit_sent        (new_flit_sent),
      .control_ack          (control_ack),
      .control_nak_kind     (control_nak_kind),
      .control_nak_offset   (control_nak_offset),
      .nak_sent             (nak_sent),
      .update_class         (update_class),
      .update_credit        (update_credit),
      .update_sent          (update_sent),
      .transmit_enable      (transmit_enable),
      .training_enable      (training_enable),
      .training_set         (training_set_tx),
      .training_sent        (training_sent),
      .training_started     (training_started),
      .transmit_busy        (packer_busy),
      .beat_strobe          (beat_strobe),
      .strobe_first         (strobe_first),
      .tx_beat              (tx_beat),
      .tx_beat_valid        (tx_beat_valid),
      .tx_beat_start        (tx_beat_start)
  );

  ikr_flit_receiver #(
      .Cfg(Cfg)
  ) u_flit_receiver (
      .clk             (clk),
      .rst_n           (port_rst_n),
      .link_state      (link_state),
      .rx_beat         (rx_beat),
      .rx_beat_valid   (rx_beat_valid),
      .rx_beat_start   (rx_beat_start),
      .fec_fix         (fec_fix),
      .flit_valid      (flit_valid),
      .flit_half       (flit_half),
      .flit_data       (flit_data),
      .flit_control    (flit_control),
      .flit_good       (flit_good),
      .training_valid  (training_valid),
      .training_set    (training_set_rx),
      .hold_available  (hold_available),
      .hold_read_enable(hold_read_enable),
      .hold_read_half  (hold_read_half),
      .hold_read_data  (hold_read_data),
      .hold_release    (hold_release),
      .tlp_hdr_valid   (rx_tlp_hdr_valid),
      .tlp_hdr_ready   (rx_tlp_hdr_ready),
      .tlp_hdr         (rx_tlp_hdr),
      .tlp_beat_valid  (rx_tlp_beat_valid),
      .tlp_beat_ready  (rx_tlp_beat_ready),
      .tlp_beat        (rx_tlp_beat),
      .report          (reports[ReportReceiver])
  );

  ikr_replay_engine #(
      .Cfg(Cfg)
  ) u_replay_engine (
      .clk                  (clk),
      .rst_n                (port_rst_n),
      .control              (control),
      .width                (choice.width),
      .link_up              (link_up),
      .recovery_exit        (recovery_exit),
      .replay_write_valid   (replay_write_valid),
      .replay_write_sequence(replay_write_sequence),
      .replay_write_index   (replay_write_index),
      .replay_write_data    (replay_write_data),
      .resend_valid         (resend_valid),
      .resend_ready         (resend_ready),
      .resend_sequence      (resend_sequence),
      .resend_index         (resend_index),
      .resend_data          (resend_data),
      .next_sequence        (next_sequence),
      .window_full          (window_full),
      .new_flit_sent        (new_flit_sent),
      .control_ack          (control_ack),
      .control_nak_kind     (control_nak_kind),
      .control_nak_offset   (control_nak_offset),
      .nak_sent             (nak_sent),
      .flit_valid           (flit_valid),
      .flit_half            (flit_half),
      .flit_data            (flit_data),
      .flit_control         (flit_control),
      .flit_good            (flit_good),
      .hold_available       (hold_available),
      .hold_read_enable     (hold_read_enable),
      .hold_read_half       (hold_read_half),
      .hold_read_data       (hold_read_data),
      .hold_release         (hold_release),
      .acked_sequence       (status.replay_acked),
      .expected_sequence    (status.receive_expected),
      .round_trip           (status.round_trip),
      .report               (reports[ReportReplay])
  );

  assign status.replay_next = next_sequence;

  // ---------------------------------------------------------------------------
  // Lanes, link control and errors
  // ---------------------------------------------------------------------------
  ikr_lane_unit #(
      .Cfg(Cfg)
  ) u_lane_unit (
      .clk               (clk),
      .rst_n             (port_rst_n),
      .control           (control),
      .lanes_present     (lanes_present),
      .tick_us           (tick_us),
      .lane_test_start   (lane_test_start),
      .lane_test_active  (lane_test_active),
      .long_request      (long_request),
      .link_in_l0        (link_up),
      .lane_test_done    (lane_test_done),
      .lane_test_failed  (lane_test_failed),
      .choice            (choice),
      .lt1_seen          (lt1_seen),
      .lanes_some_lost   (lanes_some_lost),
      .lanes_all_lost    (lanes_all_lost),
      .lane_marked       (lane_marked),
      .repair_due        (repair_due),
      .long_test         (long_test),
      .receive_mask      (status.receive_mask),
      .partner_mask      (status.partner_mask),
      .bad_lanes         (status.bad_lanes),
      .lane_corrected    (status.lane_corrected),
      .beat_strobe       (beat_strobe),
      .strobe_first      (strobe_first),
      .tx_beat           (tx_beat),
      .tx_beat_valid     (tx_beat_valid),
      .tx_beat_start     (tx_beat_start),
      .rx_beat           (rx_beat),
      .rx_beat_valid     (rx_beat_valid),
      .rx_beat_start     (rx_beat_start),
      .fec_fix           (fec_fix),
      .pipe_tx_data      (pipe_tx.data),
      .pipe_tx_data_valid(pipe_tx.data_valid),
      .pipe_tx_start_flit(pipe_tx.start_flit),
      .transmit_busy     (lane_busy),
      .pipe_rx_data      (pipe_rx.data),
      .pipe_rx_data_valid(pipe_rx.data_valid),
      .pipe_rx_start_flit(pipe_rx.start_flit),
      .pipe_rx_valid     (pipe_rx.valid),
      .pipe_rx_elec_idle (pipe_rx.elec_idle)
  );

  assign transmit_idle = !packer_busy && !lane_busy;

  ikr_link_training #(
      .Cfg(Cfg)
  ) u_link_training (
      .clk                  (clk),
      .rst_n                (port_rst_n),
      .control              (control),
      .contained            (contained),
      .tick_us              (tick_us),
      .advertised_posted    (advertised_posted),
      .advertised_non_posted(advertised_non_posted),
      .advertised_completion(advertised_completion),
      .partner_credit_valid (partner_credit_valid),
      .partner_posted       (partner_posted),
      .partner_non_posted   (partner_non_posted),
      .partner_completion   (partner_completion),
      .transmit_enable      (transmit_enable),
      .training_enable      (training_enable),
      .training_set_tx      (training_set_tx),
      .training_sent        (training_sent),
      .training_started     (training_started),
      .transmit_idle        (transmit_idle),
      .training_valid       (training_valid),
      .training_set_rx      (training_set_rx),
      .flit_valid           (flit_valid),
      .flit_half            (flit_half),
      .flit_good            (flit_good),
      .flit_control         (flit_control),
      .lane_test_start      (lane_test_start),
      .lane_test_active     (lane_test_active),
      .long_request         (long_request),
      .lane_test_done       (lane_test_done),
      .lane_test_failed     (lane_test_failed),
      .long_test            (long_test),
      .choice               (choice),
      .lt1_seen             (lt1_seen),
      .lanes_some_lost      (lanes_some_lost),
      .lanes_all_lost       (lanes_all_lost),
      .lane_marked          (lane_marked),
      .repair_due           (repair_due),
      .pipe_elec_idle       (pipe_tx.elec_idle),
      .pipe_power_down      (pipe_tx.power_down),
      .pipe_phy_reset_n     (pipe_tx.phy_reset_n),
      .pipe_phy_status      (pipe_rx.phy_status),
      .link_state           (link_state),
      .reported_state       (reported_state),
      .link_up              (link_up),
      .tlp_enable           (tlp_enable),
      .link_trained         (link_trained),
      .recovery_exit        (recovery_exit),
      .old_width            (old_width),
      .report               (reports[ReportLink])
  );

  ikr_error_unit #(
      .Cfg        (Cfg),
      .ReportCount(ReportCount)
  ) u_error_unit (
      .clk             (error_clk),
      .rst_n           (rst_n),
      .control         (control),
      .tick_us         (tick_us),
      .reports         (reports),
      .port_in_reset   (!port_rst_n),
      .master_idle     (master_idle),
      .tracker_idle    (tracker_idle),
      .host_idle       (host_idle),
      .contained       (contained),
      .release_reset   (release_reset),
      .error_status    (status.error_status),
      .header_log_valid(status.header_log_valid),
      .header_log      (status.header_log),
      .error_counters  (status.error_counters),
      .quiesced        (status.quiesced),
      .irq             (irq)
  );

  // ---------------------------------------------------------------------------
  // Status and host view
  // ---------------------------------------------------------------------------
  assign status.link_state = reported_state;
  assign status.link_up = link_up;
  assign status.contained = contained;
  assign status.posted_dropped = posted_dropped;
  assign status.partner_posted = partner_posted;
  assign status.partner_non_posted = partner_non_posted;
  assign status.partner_completion = partner_completion;
  assign status.width = choice.width;
  assign status.group = choice.group;
  assign status.old_width = old_width;
  assign status.lane_test = lane_test_active;
  assign status.long_test = long_test;

  // A link that went back to detect or to disabled has lost its outstanding requests, so the
  // tracker ends them as on containment and the port refuses requests until the link retrains.
  assign link_in_service = (link_state == LinkL0) || (link_state == LinkRecovery);

  assign port_in_reset = !port_rst_n;
  assign port_contained = contained;
  assign port_available = port_rst_n && link_trained && link_in_service && !contained
      && control.enable && !control.disable_link;

`ifndef SYNTHESIS
  // The error unit keeps sampling while the core's clock is stopped, which the top does only with
  // the core in reset, so no unit of the core may hold a report up in reset
  logic [ErrorCount-1:0] core_events;

  always_comb begin
    core_events = '0;
    for (int source = 0; source < ReportCount; source++) begin
      if (source != ReportHost) begin
        core_events = core_events | reports[source].events;
      end
    end
  end

  no_report_in_reset :
  assert property (@(posedge error_clk) disable iff (!rst_n) !port_rst_n |-> core_events == '0);
`endif

endmodule
