// Simulation model shared by the ASAP7 fakeram7 single-port macros.
module fakeram7_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  import "DPI-C" function int tk_ram_upset(
    input string name,
    input int    row,
    input int    width
  );

  // Contents start unknown, as in silicon.
  logic [WIDTH-1:0] mem[DEPTH];
  string name;

  initial name = $sformatf("%m");

  // A write leaves the read port undefined. A read first asks the testbench
  // whether to flip one bit of the row for good.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      automatic int upset = tk_ram_upset(name, int'(addr_in), int'(WIDTH));
      automatic logic [WIDTH-1:0] flip = '0;
      if (upset >= 0 && upset < int'(WIDTH)) begin
        flip[upset] = 1'b1;
        mem[addr_in] <= mem[addr_in] ^ flip;
      end
      rd_out <= mem[addr_in] ^ flip;
    end
  end

endmodule
