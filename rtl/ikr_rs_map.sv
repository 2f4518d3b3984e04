// RS(255,253) parity or syndrome contribution of one beat, as one XOR tree per output bit
module ikr_rs_map
  import ikr_pkg::*;
  import ikr_flit_pkg::*;
#(
    parameter int unsigned First = 0,
    parameter int unsigned Count = BeatBytes,
    parameter bit Syndrome = 1'b0
) (
    input  logic [    BeatWidth-1:0] data,
    output logic [SyndromeWidth-1:0] result
);

  for (genvar out_bit = 0; out_bit < SyndromeWidth; out_bit++) begin : g_bit
    localparam logic [BeatWidth-1:0] Row = Syndrome ? rs_syndrome_row(
        out_bit, First
    ) : rs_parity_row(
        out_bit, First, Count
    );

    assign result[out_bit] = ^(data & Row);
  end

endmodule
