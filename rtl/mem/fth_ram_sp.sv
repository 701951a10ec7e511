// One-port SECDED RAM on flops or on a grid of ASAP7 macros.
module fth_ram_sp
  import fth_mem_pkg::*;
#(
    parameter int unsigned WORDS = 32,
    parameter int unsigned DATA_W = 32,
    parameter string MACRO = "",  // empty selects flops
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [DATA_W-1:0] i_wdata,
    output logic [DATA_W-1:0] o_rdata,
    output logic              o_rvalid,
    output logic              o_err_corr,
    output logic              o_err_uncorr
);

  localparam int unsigned CODE_W = DATA_W + secded_check_width(DATA_W);

  logic              read;
  logic              write;
  logic [ADDR_W-1:0] ram_addr;
  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] read_code;
  logic              rvalid_r;

  // SCRUB AND SECDED
  // The scrub address also serves reads, which are held off until it ends.
  fth_ram_secded #(
      .WORDS (WORDS),
      .DATA_W(DATA_W)
  ) u_secded (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_read      (i_en & ~i_we),
      .i_write     (i_en & i_we),
      .i_waddr     (i_addr),
      .i_wdata     (i_wdata),
      .o_read      (read),
      .o_write     (write),
      .o_waddr     (ram_addr),
      .o_wcode     (write_code),
      .i_rcode     (read_code),
      .i_rvalid    (rvalid_r),
      .o_rdata     (o_rdata),
      .o_err_corr  (o_err_corr),
      .o_err_uncorr(o_err_uncorr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rvalid_r <= 1'b0;
    else rvalid_r <= read;
  end

  assign o_rvalid = rvalid_r;

  // STORAGE
  if (MACRO == "") begin : g_flop
    if (WORDS * CODE_W > FLOP_ARRAY_MAX_BITS) begin : g_size_check
      $error(
          "fth_ram_sp: %0d x %0d bits on flops exceeds %0d bits, name a macro",
          WORDS,
          CODE_W,
          FLOP_ARRAY_MAX_BITS
      );
    end

    logic [CODE_W-1:0] mem_r[WORDS];
    logic [CODE_W-1:0] read_code_r;

    // Plain always so that the simulation backdoor below may also write the
    // array.
    always @(posedge i_clk) begin
      if (write) mem_r[ram_addr] <= write_code;
    end

    always_ff @(posedge i_clk) begin
      if (read) read_code_r <= mem_r[ram_addr];
    end

    assign read_code = read_code_r;

`ifndef SYNTHESIS
    // BACKDOOR
    function automatic void flip_bit(input logic [ADDR_W-1:0] addr,
                                     input logic [$clog2(CODE_W)-1:0] bit_index);
      mem_r[addr][bit_index] = ~mem_r[addr][bit_index];
    endfunction

    function automatic logic [CODE_W-1:0] peek(input logic [ADDR_W-1:0] addr);
      return mem_r[addr];
    endfunction
`endif
  end else begin : g_macro
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned CELL_ADDR_W = $clog2(macro_depth(MACRO));
    localparam int unsigned COLS = grid_cols(CODE_W, MACRO);
    localparam int unsigned ROWS = grid_rows(WORDS, MACRO);
    localparam int unsigned GRID_W = COLS * MACRO_WIDTH;

    if (macro_depth(MACRO) == 0 || macro_is_regfile(MACRO)) begin : g_name_check
      $error("fth_ram_sp: %s is not a one-port ASAP7 macro", MACRO);
    end

    logic [  ROWS-1:0] row_read;
    logic [  ROWS-1:0] row_write;
    logic [GRID_W-1:0] grid_wdata;
    logic [GRID_W-1:0] grid_rdata [ROWS];

    // Reads and writes share ram_addr, so both halves of the row decode agree.
    fth_ram_grid #(
        .WORDS (WORDS),
        .CODE_W(CODE_W),
        .MACRO (MACRO)
    ) u_grid (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_read      (read),
        .i_raddr     (ram_addr),
        .i_write     (write),
        .i_waddr     (ram_addr),
        .i_wcode     (write_code),
        .o_row_read  (row_read),
        .o_row_write (row_write),
        .o_grid_wdata(grid_wdata),
        .i_grid_rdata(grid_rdata),
        .o_rcode     (read_code)
    );

    // MACRO GRID
    // Stored bit b of word a sits in g_row[a / MACRO_DEPTH].g_col[b / MACRO_WIDTH]
    // at word a % MACRO_DEPTH, bit b % MACRO_WIDTH. Simulation reaches it through
    // u_cell.g_macro.u_macro.flip_bit() and peek().
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fth_ram_sp_cell #(
            .MACRO(MACRO)
        ) u_cell (
            .i_clk  (i_clk),
            .i_ce   (row_read[r] | row_write[r]),
            .i_we   (write),
            .i_addr (CELL_ADDR_W'(ram_addr)),
            .i_wdata(grid_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .o_rdata(grid_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> 32'(i_addr) < WORDS)
  else $error("fth_ram_sp: address %0d out of range", i_addr);
`endif

endmodule
