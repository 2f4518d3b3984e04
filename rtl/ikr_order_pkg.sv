// Types shared by the ordering queues and the DMA master
package ikr_order_pkg;
  import ikr_pkg::*;

  // Transmit stamps are wider than the receive ones, so a request that waits behind a class
  // starved of credit cannot see the posted count wrap before the starvation timer fires.
  localparam int unsigned TxStampWidth = 32;
  localparam int unsigned SlotBeatsWidth = 4;  // payload beats of one TLP, at most 9
  localparam int unsigned PayloadBytesWidth = 11;  // bytes of one TLP payload, at most 576

  typedef struct packed {
    logic [TxStampWidth-1:0] total;
    logic [TxStampWidth-1:0] bucket_count;
    logic [BucketWidth-1:0]  bucket;
  } ikr_tx_stamp_t;

  typedef struct packed {
    ikr_tlp_hdr_t  hdr;
    logic [31:0]   data;
    ikr_tx_stamp_t stamp;
  } ikr_tx_np_entry_t;

  typedef struct packed {
    ikr_tlp_hdr_t  hdr;
    ikr_tx_stamp_t stamp;
  } ikr_tx_cpl_entry_t;

  // Payload read order from the arbiter to the beat streamer
  typedef struct packed {
    ikr_class_e                   source;
    logic                         discard;
    logic [SlotBeatsWidth-1:0]    beats;
    logic [PayloadBytesWidth-1:0] bytes;
    logic [31:0]                  data;
  } ikr_tx_job_t;

  typedef struct packed {
    ikr_tlp_hdr_t hdr;
    ikr_stamp_t   stamp;
  } ikr_rx_np_entry_t;

  // One inbound read between AR issue and its last completion header
  localparam int unsigned ReadDwordsWidth = 8;  // at most 128 DW
  localparam int unsigned ReadBytesWidth = 10;  // at most 512 bytes

  typedef struct packed {
    logic [IdWidth-1:0]         requester_id;
    logic [TagWidth-1:0]        tag;
    logic                       ro;
    logic                       ido;
    logic                       ns;
    logic [4:0]                 address_dword;  // address bits 6:2
    logic [1:0]                 lead;           // disabled bytes ahead of the first enabled one
    logic [ReadDwordsWidth-1:0] length;
    logic [ReadDwordsWidth-1:0] first_dwords;   // DW in the first completion
    logic [ReadDwordsWidth-1:0] max_dwords;     // maximum payload in DW
    logic [SlotBeatsWidth-1:0]  read_beats;     // R beats
    logic [SlotBeatsWidth-1:0]  payload_beats;  // completion buffer slots
    logic [ReadBytesWidth-1:0]  end_offset;     // one past the last enabled byte
  } ikr_dma_read_t;

  // Payload beats of a TLP of the given length in DW
  function automatic logic [SlotBeatsWidth-1:0] ikr_payload_beats(logic [LengthWidth-1:0] length);
    logic [LengthWidth:0] rounded;
    rounded = {1'b0, length} + (LengthWidth + 1)'(15);
    return SlotBeatsWidth'(rounded >> 4);
  endfunction

  // 16-byte credit units of a payload of the given length in DW
  function automatic logic [DataCreditWidth-1:0] ikr_data_units(logic [LengthWidth-1:0] length);
    logic [LengthWidth:0] rounded;
    rounded = {1'b0, length} + (LengthWidth + 1)'(3);
    return DataCreditWidth'(rounded >> 2);
  endfunction

  // A completion that carries payload beats in the buffer but goes out without data
  function automatic logic ikr_cpl_aborted(ikr_tlp_kind_e kind, ikr_cpl_status_e status);
    return (kind == KindCplData) && (status != CplSuccess);
  endfunction

endpackage
