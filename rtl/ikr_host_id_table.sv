// Per-ID counts of admitted and answered requests, with the target of the last one admitted.
// The difference of the two counts is the number outstanding; the admitted count at admission is
// the request's ticket, and a response may leave once the answered count has reached its ticket.
module ikr_host_id_table
  import ikr_pkg::*;
  import ikr_host_pkg::*;
#(
    parameter int unsigned HeadCount = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic             [ AxiIdWidth-1:0] lookup_id,
    output logic             [TicketWidth-1:0] lookup_issued,
    output logic                               lookup_busy,
    output ikr_host_target_e                   lookup_target,

    input logic                              issue_valid,
    input logic             [AxiIdWidth-1:0] issue_id,
    input ikr_host_target_e                  issue_target,

    input logic                  serve_valid,
    input logic [AxiIdWidth-1:0] serve_id,

    input  logic [HeadCount-1:0][ AxiIdWidth-1:0] head_id,
    output logic [HeadCount-1:0][TicketWidth-1:0] head_served
);

  logic [IdCount-1:0][TicketWidth-1:0] issued;
  logic [IdCount-1:0][TicketWidth-1:0] served;
  ikr_host_target_e [IdCount-1:0] target;

  assign lookup_issued = issued[lookup_id];
  assign lookup_busy   = issued[lookup_id] != served[lookup_id];
  assign lookup_target = target[lookup_id];

  for (genvar head = 0; head < HeadCount; head++) begin : g_head
    assign head_served[head] = served[head_id[head]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued <= '0;
      served <= '0;
      target <= {IdCount{TargetLocal}};
    end else begin
      if (issue_valid) begin
        issued[issue_id] <= issued[issue_id] + 1'b1;
        target[issue_id] <= issue_target;
      end
      if (serve_valid) begin
        served[serve_id] <= served[serve_id] + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // An answer only for an outstanding request
  serve_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      serve_valid |-> issued[serve_id] != served[serve_id]);
  // Tickets never wrap onto an outstanding request
  issue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> TicketWidth'(issued[issue_id] + 1'b1) != served[issue_id]);
`endif

endmodule
