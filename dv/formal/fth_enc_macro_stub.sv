// Frame buffer macro for the encode proof, which cuts the frame buffer at its outputs.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic unused_in;

  assign unused_in = ^{clk, ce_in, we_in, addr_in, wd_in};
  assign rd_out = '0;

endmodule
