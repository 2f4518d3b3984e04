# A done flag set at the fetch is never read, because the slot's next grant clears it before the
# fetch pointer comes back. The proof needs the grant protocol that the tag tracker asserts
# (grant_follows_ring) as an assumption, which eqy cannot take, so it is a miter run by sby.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# Unmutated copy
read_slang --top ikr_cpl_return gold/ikr_pkg.sv gold/ikr_tag_pkg.sv gold/common/ikr_fifo.sv gold/common/ikr_ram_1r1w.sv gold/ikr_cpl_return.sv
hierarchy -top ikr_cpl_return
proc
flatten
memory -nomap
# Both copies write the ring and record RAMs from the same inputs and read them at the fetch,
# which the miter holds equal, so the RAMs are cut at their read data and the copies share it.
expose -input w:u_ring.read_data w:u_records.read_data
opt_clean
rename ikr_cpl_return gold
design -stash gold

# Mutated copy
read_slang --top ikr_cpl_return gate/ikr_pkg.sv gate/ikr_tag_pkg.sv gate/common/ikr_fifo.sv gate/common/ikr_ram_1r1w.sv gate/ikr_cpl_return.sv
hierarchy -top ikr_cpl_return
proc
flatten
memory -nomap
expose -input w:u_ring.read_data w:u_records.read_data
opt_clean
rename ikr_cpl_return gate
design -copy-from gold -as gold gold

# Every register but the done flags and the flushed flag is compared with the outputs
expose -dff gold gate
delete -port gold/done gold/fetch_flushed gate/done gate/fetch_flushed
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.done miter/w:gate.done miter/w:gold.fetch_flushed miter/w:gate.fetch_flushed
cd miter
rename gold.done gold_done
rename gate.done gate_done
rename gold.fetch_flushed gold_fetch_flushed
rename gate.fetch_flushed gate_fetch_flushed
cd ..

# Assumptions and invariants
read_slang --top ikr_cpl_return_miter gate/ikr_pkg.sv gate/ikr_tag_pkg.sv ikr_cpl_return_miter.sv
hierarchy -top ikr_cpl_return_miter
flatten
setundef -undriven -anyseq
prep -top ikr_cpl_return_miter

[files]
gold gold/rtl
gate rtl

[file ikr_cpl_return_miter.sv]
// Return side against its mutant, with the tag tracker's grant protocol assumed
module ikr_cpl_return_miter
  import ikr_pkg::*;
  import ikr_tag_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 grant_valid,
    input logic [SlotWidth-1:0] grant_slot
);

  localparam int unsigned SlotCount = IkrDefaultCfg.tag_count;
  localparam int unsigned SlotIndexWidth = $clog2(SlotCount);

  logic                 trigger;
  logic [  SlotWidth:0] pending;
  logic [SlotWidth-1:0] fetch_slot;
  logic                 fetch_returning;
  logic [SlotCount-1:0] gold_done;
  logic [SlotCount-1:0] gate_done;
  logic                 gold_fetch_flushed;
  logic                 gate_fetch_flushed;
  logic                 started = 1'b0;

  miter u_miter (
      .in_clk              (clk),
      .in_rst_n            (rst_n),
      .in_grant_valid      (grant_valid),
      .in_grant_slot       (grant_slot),
      .trigger             (trigger),
      .gold_pending        (pending),
      .gold_fetch_slot     (fetch_slot),
      .gold_fetch_returning(fetch_returning),
      .gold_done           (gold_done),
      .gate_done           (gate_done),
      .gold_fetch_flushed  (gold_fetch_flushed),
      .gate_fetch_flushed  (gate_fetch_flushed)
  );

  always_ff @(posedge clk) started <= 1'b1;

  // Both copies start in reset from the same state
  always_comb begin
    if (!started) begin
      assume (!rst_n);
      assume (!trigger);
    end
  end

  // Grants take the ring's next slot and never a pending one
  always_comb begin
    if (rst_n && grant_valid) begin
      assume (pending < (SlotWidth + 1)'(SlotCount));
      assume (grant_slot == fetch_slot + SlotWidth'(pending));
    end
  end

  // The offset wraps at the ring's width before it is compared with the pending count
  function automatic logic [SlotWidth:0] ring_offset(int unsigned slot);
    logic [SlotIndexWidth-1:0] offset;
    offset = SlotIndexWidth'(slot) - fetch_slot[SlotIndexWidth-1:0];
    return (SlotWidth + 1)'(offset);
  endfunction

  // The flushed flag is read only after a fetch, and the done flags of the two copies differ only
  // in slots that are not pending
  always_comb begin
    assert (!trigger);
    assert (pending <= (SlotWidth + 1)'(SlotCount));
    if (fetch_returning) begin
      assert (gold_fetch_flushed == gate_fetch_flushed);
    end
    for (int slot = 0; slot < SlotCount; slot++) begin
      if (gold_done[slot] != gate_done[slot]) begin
        assert (ring_offset(slot) >= pending);
      end
    end
  end

endmodule
