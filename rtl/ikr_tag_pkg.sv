// Types shared by the tag tracker and its completion buffer units
package ikr_tag_pkg;
  import ikr_pkg::*;

  localparam int unsigned ChunkBytes = 64;
  localparam int unsigned ChunkWidth = 9;  // up to 512 chunks, a 32 KB buffer
  localparam int unsigned ChunkCountWidth = 4;  // up to 9 chunks a request
  localparam int unsigned SlotWidth = TagWidth;
  localparam int unsigned PositionWidth = 8;  // DW within the chunks of one request
  localparam int unsigned RemainingWidth = ByteCountWidth + 1;
  localparam int unsigned TimeWidth = 16;

  typedef enum logic [1:0] {
    OpGrant      = 2'd0,
    OpCompletion = 2'd1,
    OpTimeout    = 2'd2
  } tag_op_kind_e;

  typedef enum logic [1:0] {
    OrderTotal  = 2'd0,
    OrderBucket = 2'd1,
    OrderNone   = 2'd2
  } release_order_e;

  // One operation on the tag state table
  typedef struct packed {
    tag_op_kind_e          op;
    logic [TagWidth-1:0]   tag;
    logic [SlotWidth-1:0]  slot;
    logic [IdWidth-1:0]    requester_id;
    ikr_tag_request_t      request;
    logic [ChunkWidth-1:0] chunk_base;
    ikr_tlp_hdr_t          header;
    ikr_stamp_t            stamp;
  } tag_op_t;

  // Tag state table entry, valid while the tag's waiting flag is set
  typedef struct packed {
    logic [SlotWidth-1:0]      slot;
    logic [IdWidth-1:0]        requester_id;
    ikr_wait_kind_e            kind;
    logic                      ro;
    logic                      ido;
    logic [RemainingWidth-1:0] remaining;
    logic [6:0]                lower_address;
    logic [PositionWidth-1:0]  position;
    logic [ChunkWidth-1:0]     chunk_base;
  } tag_entry_t;

  // How a finished request leaves toward the host bridge
  typedef struct packed {
    logic           error;
    logic           quarantine;
    release_order_e order;
    ikr_stamp_t     stamp;
  } done_record_t;

  // Work for the completion writer, in pipeline order
  typedef struct packed {
    logic [SlotWidth-1:0]   slot;
    logic                   payload;
    logic                   write;
    logic [ChunkWidth-1:0]  chunk;
    logic [3:0]             offset;   // DW within the first chunk
    logic [LengthWidth-1:0] length;
    logic                   finish;
    done_record_t           record;
  } cpl_descriptor_t;

  // Grant-order ring entry for the return side
  typedef struct packed {
    logic [TagWidth-1:0]        tag;
    ikr_wait_kind_e             kind;
    logic [LengthWidth-1:0]     length;
    logic [3:0]                 offset;
    logic [ChunkWidth-1:0]      chunk_base;
    logic [ChunkCountWidth-1:0] chunks;
  } return_entry_t;

  // Grant-order ring entry for the timeout walker
  typedef struct packed {
    logic [TagWidth-1:0]  tag;
    logic [TimeWidth-1:0] grant_time;
  } timeout_entry_t;

  // Completion buffer chunks touched by a request at DW offset within its first chunk
  function automatic logic [ChunkCountWidth-1:0] chunks_needed(logic [3:0] offset,
                                                               logic [LengthWidth-1:0] length);
    logic [LengthWidth:0] dwords;
    dwords = (LengthWidth + 1)'(offset) + (LengthWidth + 1)'(length) + (LengthWidth + 1)'(15);
    return ChunkCountWidth'(dwords >> 4);
  endfunction

  // Wire form of a completion header for the error log
  function automatic logic [HeaderWidth-1:0] completion_wire(ikr_tlp_hdr_t header);
    logic [7:0] type_byte;
    type_byte = (header.kind == KindCplData) ? TlpCplD : TlpCpl;
    return {
      type_byte,
      5'b0,
      header.ido,
      header.ro,
      header.ns,
      6'b0,
      header.length,
      header.completer_id,
      header.status,
      1'b0,
      header.byte_count,
      header.requester_id,
      header.tag,
      1'b0,
      header.lower_address,
      32'b0
    };
  endfunction

endpackage
