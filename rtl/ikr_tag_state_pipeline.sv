// The one place where tag state is read and written. Grants, completion headers and timeout
// checks enter at one a cycle, read the table, decide in the second stage and write back in
// the third; a bypass from the last two stages gives every operation the state its
// predecessors left, so two operations on one tag always act in order.
module ikr_tag_state_pipeline
  import ikr_pkg::*;
  import ikr_tag_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic    op_valid,
    input tag_op_t op,

    output logic            descriptor_valid,
    output cpl_descriptor_t descriptor,

    output logic                   unexpected,
    output logic                   status_error,
    output logic                   length_error,
    output logic                   timeout,
    output logic [HeaderWidth-1:0] error_header,

    output logic [1:0] busy_count
);

  localparam int unsigned TagCount = Cfg.tag_count;
  localparam int unsigned TagIndexWidth = $clog2(TagCount);
  localparam logic [TagWidth-1:0] TagHighBits = ~TagWidth'(TagCount - 1);

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  logic                      read_valid;
  tag_op_t                   read_op;

  logic                      write_valid;
  logic                      write_enable;
  logic       [TagWidth-1:0] write_tag;
  tag_entry_t                write_entry;
  logic                      write_waiting;

  logic                      last_valid;
  logic       [TagWidth-1:0] last_tag;
  tag_entry_t                last_entry;
  logic                      last_waiting;

  logic       [TagCount-1:0] waiting;
  tag_entry_t                table_entry;

  // ---------------------------------------------------------------------------
  // State table
  // ---------------------------------------------------------------------------
  ikr_ram_1r1w #(
      .Width($bits(tag_entry_t)),
      .Depth(TagCount)
  ) u_table (
      .clk          (clk),
      .write_enable (write_enable),
      .write_address(write_tag[TagIndexWidth-1:0]),
      .write_data   (write_entry),
      .read_enable  (op_valid),
      .read_address (op.tag[TagIndexWidth-1:0]),
      .read_data    (table_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      read_op <= op;
    end
  end

  // ---------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------
  tag_entry_t current_entry;
  logic       current_waiting;

  // A flush ends every request, so nothing waits while it lasts. A core with fewer tags than the
  // tag field holds indexes its table with the low bits, and a tag above them was never granted.
  always_comb begin
    current_entry   = table_entry;
    current_waiting = waiting[read_op.tag[TagIndexWidth-1:0]];
    if (write_valid && write_enable && write_tag == read_op.tag) begin
      current_entry   = write_entry;
      current_waiting = write_waiting;
    end else if (last_valid && last_tag == read_op.tag) begin
      current_entry   = last_entry;
      current_waiting = last_waiting;
    end
    if (flush || (read_op.tag & TagHighBits) != '0) begin
      current_waiting = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  ikr_tlp_hdr_t                         header;
  logic            [RemainingWidth-1:0] byte_count;
  logic            [RemainingWidth-1:0] covered;
  logic            [RemainingWidth-1:0] needed;
  logic                                 has_data;
  logic                                 is_read;
  logic                                 foreign;
  logic                                 bad_status;
  logic                                 wrong_kind;
  logic                                 duplicate;
  logic                                 wrong_place;
  logic                                 final_part;
  release_order_e                       order;

  tag_entry_t                           next_entry;
  logic                                 next_waiting;
  logic                                 next_write;
  logic                                 next_descriptor_valid;
  cpl_descriptor_t                      next_descriptor;
  logic                                 next_unexpected;
  logic                                 next_status_error;
  logic                                 next_length_error;
  logic                                 next_timeout;

  assign header = read_op.header;
  assign byte_count = (header.byte_count == '0) ? RemainingWidth'(1 << ByteCountWidth)
      : RemainingWidth'(header.byte_count);
  assign covered = RemainingWidth'({header.length, 2'b00}) - RemainingWidth'(header.lower_address[1:0]);
  assign needed = byte_count + RemainingWidth'(header.lower_address[1:0]);
  assign has_data = (header.kind == KindCplData);
  assign is_read = (current_entry.kind != WaitCfgWrite);
  assign foreign = (header.requester_id != current_entry.requester_id) || !current_waiting;
  assign bad_status = (header.status != CplSuccess);
  assign wrong_kind = is_read ? !has_data : has_data;
  assign duplicate = is_read && (byte_count > current_entry.remaining);
  assign wrong_place = is_read && ((byte_count != current_entry.remaining)
      || (header.lower_address != current_entry.lower_address));
  assign final_part = !is_read || (RemainingWidth'({header.length, 2'b00}) >= needed);

  always_comb begin
    if (current_entry.ro && header.ro) begin
      order = OrderNone;
    end else if (current_entry.ido && header.ido) begin
      order = OrderBucket;
    end else begin
      order = OrderTotal;
    end
  end

  always_comb begin
    next_entry = current_entry;
    next_waiting = current_waiting;
    next_write = 1'b0;
    next_descriptor_valid = 1'b0;
    next_descriptor = '0;
    next_descriptor.slot = current_entry.slot;
    next_descriptor.chunk = current_entry.chunk_base
        + ChunkWidth'(current_entry.position[PositionWidth-1:4]);
    next_descriptor.offset = current_entry.position[3:0];
    next_descriptor.length = header.length;
    next_descriptor.record.stamp = read_op.stamp;
    next_descriptor.record.order = order;
    next_unexpected = 1'b0;
    next_status_error = 1'b0;
    next_length_error = 1'b0;
    next_timeout = 1'b0;

    unique case (read_op.op)
      OpGrant: begin
        next_entry.slot = read_op.slot;
        next_entry.requester_id = read_op.requester_id;
        next_entry.kind = read_op.request.kind;
        next_entry.ro = read_op.request.ro;
        next_entry.ido = read_op.request.ido;
        next_entry.remaining = (read_op.request.byte_count == '0)
            ? RemainingWidth'(1 << ByteCountWidth) : RemainingWidth'(read_op.request.byte_count);
        next_entry.lower_address = read_op.request.lower_address;
        next_entry.position = PositionWidth'(read_op.request.lower_address[5:2]);
        next_entry.chunk_base = read_op.chunk_base;
        next_waiting = 1'b1;
        next_write = 1'b1;
      end

      OpTimeout: begin
        if (current_waiting && current_entry.slot == read_op.slot) begin
          next_waiting = 1'b0;
          next_write = 1'b1;
          next_timeout = 1'b1;
          next_descriptor_valid = 1'b1;
          next_descriptor.finish = 1'b1;
          next_descriptor.record.error = 1'b1;
          next_descriptor.record.quarantine = 1'b1;
          next_descriptor.record.order = OrderNone;
        end
      end

      OpCompletion: begin
        next_descriptor_valid = has_data;
        if (foreign) begin
          next_unexpected = 1'b1;
        end else if (bad_status) begin
          next_status_error = 1'b1;
          next_waiting = 1'b0;
          next_write = 1'b1;
          next_descriptor_valid = 1'b1;
          next_descriptor.finish = 1'b1;
          next_descriptor.record.error = 1'b1;
          next_descriptor.record.order = OrderNone;
        end else if (wrong_kind) begin
          next_length_error = 1'b1;
          next_waiting = 1'b0;
          next_write = 1'b1;
          next_descriptor_valid = 1'b1;
          next_descriptor.finish = 1'b1;
          next_descriptor.record.error = 1'b1;
          next_descriptor.record.quarantine = 1'b1;
          next_descriptor.record.order = OrderNone;
        end else if (duplicate) begin
          next_unexpected = 1'b1;
        end else if (wrong_place) begin
          next_length_error = 1'b1;
          next_waiting = 1'b0;
          next_write = 1'b1;
          next_descriptor_valid = 1'b1;
          next_descriptor.finish = 1'b1;
          next_descriptor.record.error = 1'b1;
          next_descriptor.record.quarantine = 1'b1;
          next_descriptor.record.order = OrderNone;
        end else begin
          next_write = 1'b1;
          next_descriptor_valid = 1'b1;
          next_descriptor.write = has_data;
          next_descriptor.finish = final_part;
          next_waiting = !final_part;
          next_entry.remaining = current_entry.remaining - covered;
          next_entry.lower_address = {header.lower_address[6:2] + header.length[4:0], 2'b00};
          next_entry.position = current_entry.position + PositionWidth'(header.length);
        end
        next_descriptor.payload = has_data;
      end

      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Write back
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_enable <= 1'b0;
      descriptor_valid <= 1'b0;
      unexpected <= 1'b0;
      status_error <= 1'b0;
      length_error <= 1'b0;
      timeout <= 1'b0;
      last_valid <= 1'b0;
      waiting <= '0;
    end else begin
      write_valid <= read_valid;
      write_enable <= read_valid && next_write;
      descriptor_valid <= read_valid && next_descriptor_valid;
      unexpected <= read_valid && next_unexpected;
      status_error <= read_valid && next_status_error;
      length_error <= read_valid && next_length_error;
      timeout <= read_valid && next_timeout;
      last_valid <= write_valid && write_enable;
      if (flush) begin
        waiting <= '0;
      end else if (write_valid && write_enable) begin
        waiting[write_tag[TagIndexWidth-1:0]] <= write_waiting;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      write_tag <= read_op.tag;
      write_entry <= next_entry;
      descriptor <= next_descriptor;
      error_header <= completion_wire(header);
    end
    if (write_valid) begin
      last_tag   <= write_tag;
      last_entry <= write_entry;
    end
  end

  // A flush also clears the waiting flags still in the write and bypass stages. A grant decided
  // just before the flush would otherwise be written back, or bypassed to the next operation,
  // as waiting after a flush shorter than the pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_waiting <= 1'b0;
      last_waiting  <= 1'b0;
    end else begin
      if (flush) begin
        write_waiting <= 1'b0;
      end else if (read_valid) begin
        write_waiting <= next_waiting;
      end
      if (flush) begin
        last_waiting <= 1'b0;
      end else if (write_valid) begin
        last_waiting <= write_waiting;
      end
    end
  end

  assign busy_count = 2'(read_valid) + 2'(write_valid);

`ifndef SYNTHESIS
  // A completion may run to the end of the DW that holds the last byte still owed, so the last
  // one of a read that ends inside a DW carries up to three bytes past the remainder. A length
  // field of 0 stands for 1,024 DWs.
  logic [RemainingWidth-1:0] completion_bytes;
  logic [RemainingWidth-1:0] owed_bytes;

  assign completion_bytes = (header.length == '0) ? RemainingWidth'(4 << LengthWidth)
      : RemainingWidth'({header.length, 2'b00});
  assign owed_bytes = (current_entry.remaining + RemainingWidth'(header.lower_address[1:0])
      + RemainingWidth'(3)) & ~RemainingWidth'(3);

  grant_of_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_op.op == OpGrant |-> !current_waiting);
  one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {unexpected, status_error, length_error, timeout}
  ));
  finish_clears_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      descriptor_valid && descriptor.finish |-> write_enable && !write_waiting);
  nothing_waits_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $past(flush) |-> waiting == '0);
  flush_clears_stages :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      flush
  ) |-> !write_waiting && !last_waiting);
  completion_fits_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_op.op == OpCompletion && next_descriptor.write
      |-> completion_bytes <= owed_bytes);
`endif

endmodule
