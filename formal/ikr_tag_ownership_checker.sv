// Tag ownership, tracked per tag beside the tracker's own free list and quarantine
module ikr_tag_ownership_checker
  import ikr_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg,
    // storage behind the head register of the free list and quarantine FIFOs
    parameter int unsigned StoredTags = (Cfg.tag_count > 1) ? Cfg.tag_count - 1 : 1,
    parameter int unsigned StoredPointerWidth = (StoredTags > 1) ? $clog2(StoredTags) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic filled,
    input logic free_push,
    input logic [TagWidth-1:0] free_push_tag,
    input logic grant,
    input logic [TagWidth-1:0] free_head,
    input logic release_valid,
    input logic [TagWidth-1:0] release_tag,
    input logic release_quarantine,
    input logic quarantine_exit,
    input logic [TagWidth-1:0] quarantine_head,

    input logic [$clog2(Cfg.tag_count+1)-1:0] free_count,
    input logic [$clog2(Cfg.tag_count+1)-1:0] quarantine_count,
    input logic [$clog2(Cfg.tag_count+1)-1:0] outstanding,
    input logic [Cfg.tag_count-1:0] waiting,

    // free list and quarantine FIFO registers, for the induction helpers
    input logic free_head_valid,
    input logic [StoredTags-1:0][TagWidth-1:0] free_storage,
    input logic [StoredPointerWidth-1:0] free_read_pointer,
    input logic [StoredPointerWidth-1:0] free_write_pointer,
    input logic quarantine_head_valid,
    input logic [StoredTags-1:0][TagWidth-1:0] quarantine_storage,
    input logic [StoredPointerWidth-1:0] quarantine_read_pointer,
    input logic [StoredPointerWidth-1:0] quarantine_write_pointer
);

  localparam int unsigned TagCount = Cfg.tag_count;
  localparam int unsigned CountWidth = $clog2(TagCount + 1) + 1;

  typedef logic [TagCount-1:0] tag_set_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic count_t members(tag_set_t tags);
    count_t total;
    total = '0;
    for (int unsigned tag = 0; tag < TagCount; tag++) begin
      total = total + count_t'(tags[tag]);
    end
    return total;
  endfunction

  function automatic tag_set_t single(logic [TagWidth-1:0] tag);
    return tag_set_t'(1) << tag;
  endfunction

  // Tags held by a flop FIFO: its head, then one fewer stored items than its count from the read
  // pointer on
  function automatic tag_set_t fifo_tags(
      logic [TagWidth-1:0] head, logic [StoredTags-1:0][TagWidth-1:0] storage,
      logic [StoredPointerWidth-1:0] read_pointer, logic [$clog2(TagCount+1)-1:0] count);
    tag_set_t tags;
    int unsigned position;
    tags = '0;
    if (count != '0) begin
      tags = single(head);
    end
    for (int unsigned offset = 0; offset < StoredTags; offset++) begin
      position = 32'(read_pointer) + offset;
      if (position >= StoredTags) begin
        position -= StoredTags;
      end
      if (offset + 1 < 32'(count)) begin
        tags = tags | single(storage[position]);
      end
    end
    return tags;
  endfunction

  // Shadow places, taken out before they are put in
  tag_set_t in_free;
  tag_set_t in_outstanding;
  tag_set_t in_quarantine;
  tag_set_t free_next;
  tag_set_t outstanding_next;
  tag_set_t quarantine_next;

  always_comb begin
    free_next = in_free;
    outstanding_next = in_outstanding;
    quarantine_next = in_quarantine;
    if (grant) begin
      free_next = free_next & ~single(free_head);
      outstanding_next = outstanding_next | single(free_head);
    end
    if (release_valid) begin
      outstanding_next = outstanding_next & ~single(release_tag);
      if (release_quarantine) begin
        quarantine_next = quarantine_next | single(release_tag);
      end
    end
    if (quarantine_exit) begin
      quarantine_next = quarantine_next & ~single(quarantine_head);
    end
    if (free_push) begin
      free_next = free_next | single(free_push_tag);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_free <= '0;
      in_outstanding <= '0;
      in_quarantine <= '0;
    end else begin
      in_free <= free_next;
      in_outstanding <= outstanding_next;
      in_quarantine <= quarantine_next;
    end
  end

  // What each move takes must be where the move expects it
  tag_set_t placed;
  logic fill_push;
  logic release_push;
  logic exit_push;

  assign placed = in_free | in_outstanding | in_quarantine;

  assign fill_push = free_push && !filled;
  assign release_push = free_push && filled && release_valid && !release_quarantine;
  assign exit_push = free_push && filled && !(release_valid && !release_quarantine);

  // A flop FIFO's head is valid exactly when it holds an item, and its stored items run from the
  // read pointer to the write pointer
  function automatic logic fifo_consistent(logic head_valid,
                                           logic [StoredPointerWidth-1:0] read_pointer,
                                           logic [StoredPointerWidth-1:0] write_pointer,
                                           logic [$clog2(TagCount+1)-1:0] count);
    int unsigned stored;
    int unsigned expected_write;
    stored = (count == '0) ? 0 : 32'(count) - 1;
    expected_write = 32'(read_pointer) + stored;
    if (expected_write >= StoredTags) begin
      expected_write -= StoredTags;
    end
    return (head_valid == (count != '0)) && (32'(count) <= StoredTags + 1)
        && (32'(read_pointer) < StoredTags)
        && (32'(write_pointer) == expected_write);
  endfunction

  // Properties
  grant_of_free_tag :
  assert property (@(posedge clk) !rst_n || !grant
      || ((32'(free_head) < TagCount) && in_free[free_head]));
  release_of_outstanding_tag :
  assert property (@(posedge clk) !rst_n || !release_valid
      || ((32'(release_tag) < TagCount) && in_outstanding[release_tag]));
  exit_of_quarantined_tag :
  assert property (@(posedge clk) !rst_n || !quarantine_exit
      || ((32'(quarantine_head) < TagCount) && in_quarantine[quarantine_head]));
  fill_of_new_tag :
  assert property (@(posedge clk) !rst_n || !fill_push
      || ((32'(free_push_tag) < TagCount)
      && !placed[free_push_tag]));
  free_push_by_release_or_exit :
  assert property (@(posedge clk) !rst_n || !free_push || fill_push
      || (release_push && (free_push_tag == release_tag))
      || (exit_push && quarantine_exit && (free_push_tag == quarantine_head)));
  places_exclusive :
  assert property (@(posedge clk) !rst_n || (((in_free & in_outstanding) == '0)
      && ((in_free & in_quarantine) == '0) && ((in_outstanding & in_quarantine) == '0)));
  places_complete :
  assert property (@(posedge clk) !rst_n || !filled || (placed == '1));
  free_list_matches :
  assert property (@(posedge clk) !rst_n || (members(in_free) == count_t'(free_count)));
  quarantine_matches :
  assert property (@(posedge clk) !rst_n || (members(in_quarantine) == count_t'(quarantine_count)));
  outstanding_matches :
  assert property (@(posedge clk) !rst_n || (members(in_outstanding) == count_t'(outstanding)));
  tags_conserved :
  assert property (@(posedge clk) !rst_n || !filled || (count_t'(free_count)
      + count_t'(outstanding) + count_t'(quarantine_count) == count_t'(TagCount)));
  waiting_tags_outstanding :
  assert property (@(posedge clk) !rst_n || ((waiting & ~in_outstanding) == '0));

  // Induction helpers: each FIFO holds exactly the tags of its place, each once, because its
  // count equals the size of the place
  fifos_consistent :
  assert property (@(posedge clk) !rst_n
      || (fifo_consistent(free_head_valid, free_read_pointer, free_write_pointer, free_count)
      && fifo_consistent(quarantine_head_valid, quarantine_read_pointer, quarantine_write_pointer,
      quarantine_count)));
  free_list_holds_free_tags :
  assert property (@(posedge clk) !rst_n
      || (fifo_tags(free_head, free_storage, free_read_pointer, free_count) == in_free));
  quarantine_holds_quarantined_tags :
  assert property (@(posedge clk) !rst_n
      || (fifo_tags(quarantine_head, quarantine_storage, quarantine_read_pointer, quarantine_count)
      == in_quarantine));

  all_tags_out :
  cover property (@(posedge clk) rst_n && filled && (in_outstanding == '1));
  quarantine_reused :
  cover property (@(posedge clk) rst_n && quarantine_exit);
  quarantine_and_outstanding :
  cover property (@(posedge clk) rst_n && (in_quarantine != '0) && (in_outstanding != '0)
      && (in_free != '0));

endmodule
