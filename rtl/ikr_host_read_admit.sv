// Admission of decoded host reads.
// A read for an available port takes one of its read slots and its R beats from the port's budget;
// without a free slot it waits at the head of AR. After the admission time it is taken off AR as an
// error entry in the port's read order and the port's admission timeout is pulsed. Reads answered
// by the bridge alone go to the local responder, subject to the same-ID hold like any other. A
// port must be available both at the AR handshake and at admission.
module ikr_host_read_admit
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter ikr_cfg_t Cfg = IkrDefaultCfg
) (
    input logic clk,
    input logic rst_n,
    input logic [15:0] admission_timeout,
    input logic [PortCount-1:0] port_available,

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
    input logic [PortCount-1:0]                read_done,
    input logic [PortCount-1:0]                read_done_error_only,
    input logic [PortCount-1:0][AxiLenWidth:0] read_done_beats,

    output logic                 [PortCount-1:0] read_valid,
    input  logic                 [PortCount-1:0] read_ready,
    output ikr_host_read_t                       read,
    output logic                                 local_valid,
    input  logic                                 local_ready,
    output ikr_host_local_read_t                 local_read,

    output logic [PortCount-1:0] host_admission_timeout
);

  localparam int unsigned TotalWidth = $clog2(Cfg.host_reads + 1);
  localparam int unsigned PortReadWidth = $clog2(Cfg.host_reads_per_port + 1);
  localparam int unsigned BeatCountWidth = $clog2(Cfg.host_beats_per_port + 1);
  localparam int unsigned ErrorCountWidth = $clog2(ErrorReadsPerPort + 1);

  logic [TotalWidth-1:0] total_reads;
  logic [PortCount-1:0][PortReadWidth-1:0] port_reads;
  logic [PortCount-1:0][BeatCountWidth-1:0] port_beats;
  logic [PortCount-1:0][ErrorCountWidth-1:0] error_reads;
  logic [15:0] wait_count;

  logic port;
  logic to_port;
  ikr_host_target_e target;
  logic hold;
  logic slot_free;
  logic timed_out;
  logic error_room;
  logic accept_port;
  logic accept_local;
  logic [BeatCountWidth:0] beats_after;

  assign lookup_id = request.ax.id;
  assign port = request.port;
  assign to_port = !request.error && request.handshake_available[port] && port_available[port];
  assign target = to_port ? ikr_host_target_e'({1'b0, port}) : TargetLocal;
  assign hold = lookup_busy && (lookup_target != target);

  // Slot check
  assign beats_after = (BeatCountWidth + 1)'(port_beats[port]) + (BeatCountWidth + 1)'(request.ax.len)
      + 1'b1;
  assign slot_free = (total_reads != TotalWidth'(Cfg.host_reads))
      && (port_reads[port] != PortReadWidth'(Cfg.host_reads_per_port))
      && (beats_after <= (BeatCountWidth + 1)'(Cfg.host_beats_per_port));
  assign timed_out = (admission_timeout != '0) && (wait_count >= admission_timeout);
  assign error_room = error_reads[port] != ErrorCountWidth'(ErrorReadsPerPort);

  assign accept_port = request_valid && to_port && !hold && (slot_free || (timed_out && error_room))
      && read_ready[port];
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
    for (int index = 0; index < PortCount; index++) begin
      read_valid[index] = accept_port && port == 1'(index);
      host_admission_timeout[index] = accept_port && !slot_free && port == 1'(index);
    end
    local_read.id = request.ax.id;
    local_read.len = request.ax.len;
    local_read.resp = request.error ? request.resp : AxiRespSlverr;
    local_read.owned = !request.error;
    local_read.port = port;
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
      port_reads  <= '0;
      port_beats  <= '0;
      error_reads <= '0;
    end else begin
      logic [TotalWidth-1:0] total_next;
      total_next = total_reads;
      for (int index = 0; index < PortCount; index++) begin
        logic add;
        logic add_error;
        logic remove;
        logic remove_error;
        add = read_valid[index] && slot_free;
        add_error = read_valid[index] && !slot_free;
        remove = read_done[index] && !read_done_error_only[index];
        remove_error = read_done[index] && read_done_error_only[index];
        total_next = total_next + TotalWidth'(add) - TotalWidth'(remove);
        port_reads[index] <= port_reads[index] + PortReadWidth'(add) - PortReadWidth'(remove);
        port_beats[index] <= port_beats[index]
            + (add ? BeatCountWidth'(request.ax.len) + 1'b1 : '0)
            - (remove ? BeatCountWidth'(read_done_beats[index]) : '0);
        error_reads[index] <= error_reads[index] + ErrorCountWidth'(add_error)
            - ErrorCountWidth'(remove_error);
      end
      total_reads <= total_next;
    end
  end

`ifndef SYNTHESIS
  for (genvar index = 0; index < PortCount; index++) begin : g_check
    port_reads_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_reads[index] <= PortReadWidth'(Cfg.host_reads_per_port));
    port_beats_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_beats[index] <= BeatCountWidth'(Cfg.host_beats_per_port));
    error_reads_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        error_reads[index] <= ErrorCountWidth'(ErrorReadsPerPort));
  end
  total_reads_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) total_reads <= TotalWidth'(Cfg.host_reads));
  unavailable_port_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && !request.handshake_available[port] |-> !to_port);
  admitted_read_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid && to_port && !hold && (slot_free || (timed_out && error_room))
      |-> read_ready[port]);
  timeout_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) host_admission_timeout != '0 |-> timed_out);
`endif

endmodule
