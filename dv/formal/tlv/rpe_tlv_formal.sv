module rpe_tlv_formal
  import rpe_pkg::*;
#(
    parameter int BYTES = TLV_REGION_BYTES
) (
    input logic                clk,
    input logic                reset_in,
    input logic                advance,
    input logic [WINDOW_W-1:0] window,
    input region_t             region_in,
    input tlv_prof_t           prof
);

  region_t          region;
  tlv_result_t      result;
  logic [BYTES-1:0] starts;
  logic [3:0]       age = '0;
  logic             rst_n;
  logic             tracking;
  logic [3:0]       edges;

  rpe_tlv #(
      .REGION_BYTES(BYTES)
  ) u_tlv (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .window (window),
      .region (region),
      .prof   (prof),
      .result (result),
      .starts (starts)
  );

  // reset in the first cycle, or free where one clock edge is checked from free registers
`ifdef RPE_LEMMA_CARRY
  assign rst_n = !reset_in;
`elsif RPE_LEMMA_WALK
  assign rst_n = !reset_in;
`else
  assign rst_n = age != 0;
`endif

  // the engine contract covers regions of 1 to BYTES bytes
  always_comb begin
    region = region_in;
    if (region.valid) assume (region.length >= 9'd1 && region.length <= 9'(BYTES));
  end

  always_ff @(posedge clk) begin
    if (age != 4'hf) age <= age + 4'd1;
  end

`ifdef RPE_TLV_TIMING
  // the first region taken after reset is followed to the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      edges    <= '0;
    end else if (advance) begin
      if (!tracking && region.valid) begin
        tracking <= 1'b1;
        edges    <= 4'd1;
      end else if (tracking && edges != 4'hf) begin
        edges <= edges + 4'd1;
      end
    end
  end

  // nothing leaves before it, and it leaves exactly LAT_TLV_ENGINE advancing
  // edges later. the checks are immediate because a clocked check is reported
  // one step late, which would leave the last step unchecked
  always_comb begin
    if (rst_n) begin
      if (!tracking || edges < 4'(LAT_TLV_ENGINE)) assert (!result.valid);
      if (tracking && edges == 4'(LAT_TLV_ENGINE)) assert (result.valid);
      if (!result.valid) assert (starts == '0);
    end
  end

  always_comb begin
    if (rst_n && tracking && edges == 4'(LAT_TLV_ENGINE)) begin
      cover (result.exc == EXC_NONE && starts[BYTES-1]);
      cover (result.exc == EXC_TLV_LENGTH && starts[BYTES-1]);
      cover (result.exc == EXC_TLV_LIMIT && starts == '1);
      cover (result.exc == EXC_NONE && result.records[0].valid && !advance && age == 4'd7);
    end
  end
`endif

endmodule
