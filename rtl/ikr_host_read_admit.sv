// Admission of decoded host reads.
// A read for an available link takes one of its read slots and its R beats from the link's budget;
// without a free slot it waits at the head of AR. A bifurcated port gives each link half its slots
// and beats, and an unbifurcated port gives them all to link A. After the admission time the read
// is taken off AR as an error entry in the link's read order and the link's admission timeout is
// pulsed. Reads answered by the bridge alone go to the local responder, subject to the same-ID hold
// like any other. A link must be available both at the AR handshake and at admission.
module ikr_host_read_admit
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] admission_timeout,
    input ikr_port_mode_e [PortCount-1:0] port_mode,
    input logic [LinkTargetCount-1:0] port_available,

    input  logic              request_valid,
    output logic              request_ready,
    input  ikr_host_request_t request,

    // ID table
    output logic             [AxiIdWidth-1:0] lookup_id,
    input  logic                              lookup_busy,
    input  ikr_host_target_e                  lookup_target,
    output logic                              issue_valid,
    output ikr_host_target_e                  issue_target,

    // Read slots freed
    input logic [LinkTargetCount-1:0]                read_done,
    input logic [LinkTargetCount-1:0]                read_done_error_only,
    input logic [LinkTargetCount-1:0][AxiLenWidth:0] read_done_beats,

    output logic                 [LinkTargetCount-1:0] read_valid,
    input  logic                 [LinkTargetCount-1:0] read_ready,
    output ikr_host_read_t                             read,
    output logic                                       local_valid,
    input  logic                                       local_ready,
    output ikr_host_local_read_t                       local_read,

    output logic [LinkTargetCount-1:0] host_admission_timeout
);

  localparam int unsigned TotalWidth = $clog2(Cfg.host_reads + 1);
  localparam int unsigned PortReadWidth = $clog2(Cfg.host_reads_per_port + 1);
  localparam int unsigned BeatCountWidth = $clog2(Cfg.host_beats_per_port + 1);
  localparam int unsigned ErrorCountWidth = $clog2(ErrorReadsPerLink + 1);
  localparam int unsigned SplitReads = Cfg.host_reads_per_port / LinkCount;
  localparam int unsigned SplitBeats = Cfg.host_beats_per_port / LinkCount;

  logic [TotalWidth-1:0] total_reads;
  logic [LinkTargetCount-1:0][PortReadWidth-1:0] link_reads;
  logic [LinkTargetCount-1:0][BeatCountWidth-1:0] link_beats;
  logic [LinkTargetCount-1:0][ErrorCountWidth-1:0] error_reads;
  logic [LinkTargetCount-1:0][PortReadWidth-1:0] read_limit;
  logic [LinkTargetCount-1:0][BeatCountWidth-1:0] beat_limit;
  logic [LinkTargetCount-1:0] link_slot_free;
  logic [15:0] wait_count;

  logic [TargetWidth-1:0] link;
  logic to_port;
  ikr_host_target_e target;
  logic hold;
  logic slot_free;
  logic timed_out;
  logic error_room;
  logic accept_port;
  logic accept_local;

  assign lookup_id = request.ax.id;
  assign link = link_target(request.port, request.link);
  assign to_port = !request.error && request.handshake_available[link] && port_available[link];
  assign target = to_port ? ikr_host_target_e'({1'b0, link}) : TargetLocal;
  assign hold = lookup_busy && (lookup_target != target);

  // Slots and beats of each link
  always_comb begin
    for (int index = 0; index < LinkTargetCount; index++) begin
      logic split;
      logic [BeatCountWidth:0] beats_after;
      split = port_mode[index/LinkCount] == ModeBifurcated;
      read_limit[index] = PortReadWidth'(split ? SplitReads : Cfg.host_reads_per_port);
      beat_limit[index] = BeatCountWidth'(split ? SplitBeats : Cfg.host_beats_per_port);
      beats_after = (BeatCountWidth + 1)'(link_beats[index]) + (BeatCountWidth + 1)'(request.ax.len)
          + 1'b1;
      link_slot_free[index] = (link_reads[index] < read_limit[index])
          && (beats_after <= (BeatCountWidth + 1)'(beat_limit[index]));
    end
  end

  // Slot check
  assign slot_free = (total_reads != TotalWidth'(Cfg.host_reads)) && link_slot_free[link];
  assign timed_out = (admission_timeout != '0) && (wait_count >= admission_timeout);
  assign error_room = error_reads[link] != ErrorCountWidth'(ErrorReadsPerLink);

  assign accept_port = request_valid && to_port && !hold && (slot_free || (timed_out && error_room))
      && read_ready[link];
  assign accept_local = request_valid && !to_port && !hold && local_ready;
  assign request_ready = accept_port || accept_local;
  assign issue_valid = request_ready;
  assign issue_target = target;

  always_comb begin
    read = '0;
    read.id = request.ax.id;
    read.addr = request.ax.addr;
    read.len = request.ax.len;
    read.size = request.ax.size;
    read.last_offset = request.last_offset;
    read.configuration = request.configuration;
    read.error_only = !slot_free;
    for (int index = 0; index < LinkTargetCount; index++) begin
      read_valid[index] = accept_port && link == TargetWidth'(index);
      host_admission_timeout[index] = accept_port && !slot_free && link == TargetWidth'(index);
    end
    local_read.id = request.ax.id;
    local_read.len = request.ax.len;
    local_read.resp = request.error ? request.resp : AxiRespSlverr;
    local_read.owned = !request.error;
    local_read.port = request.port;
  end
  assign local_valid = accept_local;

  // Admission wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (request_ready || !(request_valid && to_port && !hold)) begin
      wait_count <= '0;
    end else if (!slot_free && !timed_out) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  // Slot counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_reads <= '0;
      link_reads  <= '0;
      link_beats  <= '0;
      error_reads <= '0;
    end else begin
      logic [TotalWidth-1:0] total_next;
      total_next = total_reads;
      for (int index = 0; index < LinkTargetCount; index++) begin
        logic add;
        logic add_error;
        logic remove;
        logic remove_error;
        add = read_valid[index] && slot_free;
        add_error = read_valid[index] && !slot_free;
        remove = read_done[index] && !read_done_error_only[index];
        remove_error = read_done[index] && read_done_error_only[index];
        total_next = total_next + TotalWidth'(add) - TotalWidth'(remove);
        link_reads[index] <= link_reads[index] + PortReadWidth'(add) - PortReadWidth'(remove);
        link_beats[index] <= link_beats[index]
            + (add ? BeatCountWidth'(request.ax.len) + 1'b1 : '0)
            - (remove ? BeatCountWidth'(read_done_beats[index]) : '0);
        error_reads[index] <= error_reads[index] + ErrorCountWidth'(add_error)
            - ErrorCountWidth'(remove_error);
      end
      total_reads <= total_next;
    end
  end

`ifndef SYNTHESIS
  for (genvar index = 0; index < LinkTargetCount; index++) begin : g_check
    link_reads_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) link_reads[index] <= read_limit[index]);
    link_beats_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) link_beats[index] <= beat_limit[index]);
    error_reads_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        error_reads[index] <= ErrorCountWidth'(ErrorReadsPerLink));
  end
  for (genvar index = 0; index < PortCount; index++) begin : g_port_check
    // Both links together stay inside the port's figures
    port_split_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        (PortReadWidth + 1)'(link_reads[LinkCount*index+LinkA])
        + (PortReadWidth + 1)'(link_reads[LinkCount*index+LinkB])
        <= (PortReadWidth + 1)'(Cfg.host_reads_per_port));
    unbifurcated_link_b_empty :
    assert property (@(posedge clk) disable iff (!rst_n) port_mode[index] == ModeX8 && $stable(
        port_mode[index]
    ) |-> read_valid[LinkCount*index+LinkB] == 1'b0);
  end
  total_reads_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) total_reads <= TotalWidth'(Cfg.host_reads));
  unavailable_port_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && !request.handshake_available[link] |-> !to_port);
  admitted_read_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && to_port && !hold && (slot_free || (timed_out && error_room))
      |-> read_ready[link]);
  timeout_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) host_admission_timeout != '0 |-> timed_out);
`endif

endmodule
