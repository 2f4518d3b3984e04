// Types shared by the units of the host slave bridge
package ikr_host_pkg;
  import ikr_pkg::*;

  // Targets of a host request, link targets numbered 2 * port + link
  typedef enum logic [2:0] {
    TargetPort0LinkA = 3'd0,
    TargetPort0LinkB = 3'd1,
    TargetPort1LinkA = 3'd2,
    TargetPort1LinkB = 3'd3,
    TargetLocal      = 3'd4
  } ikr_host_target_e;

  localparam int unsigned TargetWidth = $clog2(LinkTargetCount);

  localparam int unsigned IdCount = 1 << AxiIdWidth;
  localparam int unsigned TicketWidth = 8;
  localparam int unsigned PageWidth = 12;
  localparam int unsigned ConfigWindowBits = 29;  // 512 MB
  localparam int unsigned ConfigEnableBit = 0;  // of the second window's base
  localparam int unsigned ChunkOffsetWidth = $clog2(BeatBytes);
  localparam int unsigned BeatDwords = BeatBytes / 4;
  localparam int unsigned DwordIndexWidth = $clog2(BeatDwords);
  localparam int unsigned ChunkCountWidth = PageWidth - ChunkOffsetWidth + 1;
  localparam int unsigned CfgWritesPerLink = 8;
  localparam int unsigned ErrorReadsPerLink = 4;
  localparam int unsigned LocalRequests = 8;
  localparam int unsigned ResponseSources = 2 * LinkTargetCount + 1;
  localparam int unsigned RingDepth = 32;
  localparam int unsigned RingIndexWidth = $clog2(RingDepth);
  localparam int unsigned RingPointerWidth = RingIndexWidth + 1;

  // AW or AR as the bridge sees it
  typedef struct packed {
    logic [AxiIdWidth-1:0]  id;
    logic [AddrWidth-1:0]   addr;
    logic [AxiLenWidth-1:0] len;
    logic [2:0]             size;
    logic [1:0]             burst;
  } ikr_host_ax_t;

  // Decoded request
  typedef struct packed {
    ikr_host_ax_t               ax;
    logic                       port;
    logic                       link;
    logic                       configuration;
    logic                       error;
    logic [1:0]                 resp;
    logic [PageWidth-1:0]       last_offset;          // page offset of the last byte
    logic [LinkTargetCount-1:0] handshake_available;
  } ikr_host_request_t;

  // Link target of a port's link
  function automatic logic [TargetWidth-1:0] link_target(logic port, logic link);
    return {port, link};
  endfunction

  typedef enum logic [1:0] {
    WriteDrain  = 2'd0,
    WritePosted = 2'd1,
    WriteConfig = 2'd2
  } ikr_host_write_kind_e;

  // Admitted write, in AW order
  typedef struct packed {
    ikr_host_write_kind_e   kind;
    logic                   owned;
    logic                   port;
    logic                   link;
    logic [AxiIdWidth-1:0]  id;
    logic [TicketWidth-1:0] ticket;
    logic [AddrWidth-1:0]   addr;
    logic [AxiLenWidth-1:0] len;
    logic [2:0]             size;
    logic [1:0]             resp;
  } ikr_host_write_t;

  // B waiting for release
  typedef struct packed {
    logic [AxiIdWidth-1:0]  id;
    logic [TicketWidth-1:0] ticket;
    logic [1:0]             resp;
  } ikr_host_b_t;

  // B answered by the bridge alone; owned ones take their port's turn on B
  typedef struct packed {
    ikr_host_b_t b;
    logic        owned;
    logic        port;
    logic        link;
  } ikr_host_local_b_t;

  // Bridge answer for a port's request, which takes that port's turn on B or R
  function automatic logic answer_takes_turn(logic valid, logic owned, logic owner_port,
                                             int unsigned port);
    return valid && owned && 32'(owner_port) == port;
  endfunction

  // Configuration write toward a link
  typedef struct packed {
    logic [AxiIdWidth-1:0]  id;
    logic [TicketWidth-1:0] ticket;
    logic [27:0]            offset;
    logic [3:0]             byte_enable;
    logic [31:0]            data;
  } ikr_host_cfg_write_t;

  // Admitted read toward a link
  typedef struct packed {
    logic [AxiIdWidth-1:0]  id;
    logic [AddrWidth-1:0]   addr;
    logic [AxiLenWidth-1:0] len;
    logic [2:0]             size;
    logic [PageWidth-1:0]   last_offset;
    logic                   configuration;
    logic                   error_only;
  } ikr_host_read_t;

  // Read answered by the bridge alone; owned reads take their port's turn on R
  typedef struct packed {
    logic [AxiIdWidth-1:0]  id;
    logic [AxiLenWidth-1:0] len;
    logic [1:0]             resp;
    logic                   owned;
    logic                   port;
  } ikr_host_local_read_t;

  // Entry in the return order of one link target, in tag grant order
  typedef struct packed {
    logic                        cfg_write;
    logic                        error_only;
    logic [AxiIdWidth-1:0]       id;
    logic [TicketWidth-1:0]      ticket;
    logic [ChunkOffsetWidth-1:0] offset;        // addr[5:0]
    logic [2:0]                  size;
    logic [AxiLenWidth-1:0]      len;
    logic [ChunkCountWidth-1:0]  chunks;
    logic [ChunkCountWidth-1:0]  first_beats;   // return beats of the first MRd
    logic [ChunkCountWidth-1:0]  first_chunks;  // chunks covered by the first MRd
    logic [ChunkCountWidth-1:0]  real_beats;    // return beats granted a tag
  } ikr_host_return_order_t;

  // MWr payload to read out of the beat ring, or the end of a write without payload
  typedef struct packed {
    logic                        marker;
    logic [TargetWidth-1:0]      target;
    logic                        write_done;
    logic [AxiIdWidth-1:0]       id;
    logic [TicketWidth-1:0]      ticket;
    logic [RingPointerWidth-1:0] ring_start;
    logic [DwordIndexWidth-1:0]  dword_offset;
    logic [LengthWidth-1:0]      length;
    logic [3:0]                  ring_beats;
    logic [RingPointerWidth-1:0] free_before;
  } ikr_host_job_t;

  // Rebuilt 64-byte chunk on its way to R
  typedef struct packed {
    logic [BeatWidth-1:0]        data;
    logic                        error;
    logic                        first;
    logic                        error_only;
    logic [AxiIdWidth-1:0]       id;
    logic [ChunkOffsetWidth-1:0] offset;
    logic [2:0]                  size;
    logic [AxiLenWidth-1:0]      len;
  } ikr_host_chunk_t;

  // R beat from one source
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [BeatWidth-1:0]  data;
    logic [1:0]            resp;
    logic                  last;
  } ikr_host_r_t;

endpackage
