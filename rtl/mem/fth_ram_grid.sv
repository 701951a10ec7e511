// Row decode and read return of a grid of ASAP7 macros.
module fth_ram_grid
  import fth_mem_pkg::*;
#(
    parameter int unsigned WORDS = 32,
    parameter int unsigned CODE_W = 39,
    parameter string MACRO = "fakeram7_2048x39",
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1,
    localparam int unsigned CELL_ADDR_W = $clog2(macro_depth(MACRO)),
    localparam int unsigned ROWS = grid_rows(WORDS, MACRO),
    localparam int unsigned GRID_W = grid_cols(CODE_W, MACRO) * macro_width(MACRO)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_raddr,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [CODE_W-1:0] i_wcode,
    output logic [  ROWS-1:0] o_row_read,
    output logic [  ROWS-1:0] o_row_write,
    output logic [GRID_W-1:0] o_grid_wdata,
    input  logic [GRID_W-1:0] i_grid_rdata[ROWS],
    output logic [CODE_W-1:0] o_rcode
);

  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [ ROW_W-1:0] read_row;
  logic [ ROW_W-1:0] read_row_r;
  logic [ ROW_W-1:0] write_row;
  logic [GRID_W-1:0] row_rdata;

  // ROW SELECT
  // A grid of one row has no address bits above the cell address.
  if (ROWS > 1) begin : g_rows
    logic unused_cell_address;

    assign read_row            = ROW_W'(i_raddr[ADDR_W-1:CELL_ADDR_W]);
    assign write_row           = ROW_W'(i_waddr[ADDR_W-1:CELL_ADDR_W]);
    assign unused_cell_address = ^{i_raddr[CELL_ADDR_W-1:0], i_waddr[CELL_ADDR_W-1:0]};
  end else begin : g_one_row
    logic unused_address;

    assign read_row       = '0;
    assign write_row      = '0;
    assign unused_address = ^{i_raddr, i_waddr};
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign o_row_read[r]  = i_read & (read_row == ROW_W'(r));
    assign o_row_write[r] = i_write & (write_row == ROW_W'(r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_row_r <= '0;
    else if (i_read) read_row_r <= read_row;
  end

  // WRITE DATA
  assign o_grid_wdata = GRID_W'(i_wcode);

  // READ MUX
  assign row_rdata = i_grid_rdata[read_row_r];
  assign o_rcode = row_rdata[CODE_W-1:0];

  if (GRID_W > CODE_W) begin : g_pad
    logic unused_pad;

    assign unused_pad = ^row_rdata[GRID_W-1:CODE_W];
  end

endmodule
