// Clock gate cell for the proofs: the gated clock always runs.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  assign GCLK = CLK;

endmodule
