module rpe_ram_1r1w #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef RPE_ASAP7_MACROS
  // fakeregfile_64x64 columns, one write and one read port each
  localparam int MACRO_W = 64;
  localparam int MACRO_DEPTH = 64;
  localparam int COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;

  logic [COLUMNS*MACRO_W-1:0] wr_wide;
  logic [COLUMNS*MACRO_W-1:0] rd_wide;

  logic                       read_done;
  logic [          WIDTH-1:0] rd_held;

  assign wr_wide = {{(COLUMNS * MACRO_W - WIDTH) {1'b0}}, wr_data};

  // the macro output is not specified to hold between reads, so the last
  // word read is kept here to match the behavioural model
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done <= 1'b0;
    end else begin
      read_done <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_done) begin
      rd_held <= rd_wide[WIDTH-1:0];
    end
  end

  assign rd_data = read_done ? rd_wide[WIDTH-1:0] : rd_held;

  if (DEPTH > MACRO_DEPTH) begin : g_depth_check
    $error("rpe_ram_1r1w: depth above one macro column");
  end

  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    fakeregfile_64x64 u_macro (
        .wclk     (clk),
        .rclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (6'(wr_addr)),
        .wdata_in (wr_wide[column*MACRO_W+:MACRO_W]),
        .wmask_in ({MACRO_W{1'b1}}),
        .ren_in   (rd_en),
        .raddr_in (6'(rd_addr)),
        .rdata_out(rd_wide[column*MACRO_W+:MACRO_W])
    );
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end
`endif

endmodule
