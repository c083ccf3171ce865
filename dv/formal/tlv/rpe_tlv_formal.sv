module rpe_tlv_formal
  import rpe_pkg::*;
#(
    parameter int BYTES = 16
) (
    input logic                      clk,
    input logic                      advance,
    input logic [2*BYTES-1:0][7:0]   head,
    input region_t                   region_in,
    input tlv_prof_t                 prof_in
);

  logic [WINDOW_W-1:0] window;
  region_t             region;
  tlv_prof_t           prof;

  tlv_result_t      result;
  logic [BYTES-1:0] starts;
  logic [3:0]       age = '0;
  logic             rst_n;
  logic             tracking;
  logic [3:0]       edges;
  logic [BYTES-1:0] want_starts;
  exc_e             want_exc;
  logic [BYTES-1:0] walk_starts;
  exc_e             walk_exc;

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

  assign rst_n = age != 0;

  // regions start in the first BYTES + 1 window bytes, and the rest of the window is zero
  always_comb begin
    window = '0;
    window[2*BYTES*8-1:0] = head;
    region = region_in;
    region.offset = {3'b000, region_in.offset[4:0]};
    prof = prof_in;
    prof.types = '0;
  end

  // the engine contract covers regions of 1 to REGION_BYTES bytes
  always_comb begin
    if (region.valid) begin
      assume (region.length >= 1 && region.length <= BYTES);
      assume (region.offset <= BYTES);
    end
  end

  // the first region taken after reset is followed to the output
  always_ff @(posedge clk) begin
    if (age != 4'hf) age <= age + 4'd1;
    if (!rst_n) begin
      tracking <= 1'b0;
      edges <= '0;
    end else if (advance) begin
      if (!tracking && edges == 0 && region.valid) begin
        tracking <= 1'b1;
        edges <= 4'd1;
        want_starts <= walk_starts;
        want_exc <= walk_exc;
      end else if (tracking && edges != 4'hf) begin
        edges <= edges + 4'd1;
      end
    end
  end

  // serial walk, unrolled once per region byte, in widths that hold every sum
  localparam int SUM_W = 13;

  function automatic logic [7:0] region_byte(input logic [SUM_W-1:0] index);
    logic [8:0] place;
    place = 9'(region.offset) + 9'(index[4:0]);
    return index < SUM_W'(region.length) ? window[8*place+:8] : 8'h00;
  endfunction

  always_comb begin
    logic [SUM_W-1:0] size;
    logic [4:0]       limit;
    logic [2:0]       least;
    logic [SUM_W-1:0] header;
    logic [SUM_W-1:0] p;
    logic [4:0]       n;
    logic [SUM_W-1:0] tlv_len;
    logic             done;
    logic [7:0]       value;
    size = SUM_W'(region.length);
    limit = (prof.count_limit == 0 || prof.count_limit > 16) ? 5'd16 : prof.count_limit;
    least = prof.min_tlv == 0 ? 3'd1 : prof.min_tlv;
    header = SUM_W'(prof.type_off > prof.len_off ? prof.type_off : prof.len_off) + 1'b1;
    walk_starts = '0;
    walk_exc = EXC_NONE;
    p = '0;
    n = '0;
    done = 1'b0;
    for (int step = 0; step < BYTES; step++) begin
      if (!done && p < size) begin
        walk_starts[p[3:0]] = 1'b1;
        n = n + 1'b1;
        value = region_byte(p);
        if (n > limit) begin
          walk_exc = EXC_TLV_LIMIT;
          done = 1'b1;
        end else if (prof.pad1_enable && value == prof.pad1_type) begin
          p = p + 1'b1;
        end else if (prof.end_enable && value == prof.end_type) begin
          done = 1'b1;
        end else if (p + header > size) begin
          walk_exc = EXC_TLV_LENGTH;
          done = 1'b1;
        end else begin
          value = region_byte(p + SUM_W'(prof.len_off)) & prof.len_mask;
          tlv_len = SUM_W'(value) * SUM_W'(prof.len_mult) + SUM_W'(prof.len_add);
          if (tlv_len < SUM_W'(least) || p + tlv_len > size) begin
            walk_exc = EXC_TLV_LENGTH;
            done = 1'b1;
          end else begin
            p = p + tlv_len;
          end
        end
      end
    end
  end

  // nothing leaves before it, and it leaves exactly LAT_TLV_ENGINE advancing edges later
  // checks are unclocked, because clocked ones are reported one step late and the last step would go unchecked
  always_comb begin
    if (rst_n) begin
      if (!tracking || edges < 4'(LAT_TLV_ENGINE)) assert (!result.valid);
      if (tracking && edges == 4'(LAT_TLV_ENGINE)) begin
        assert (result.valid);
        assert (starts == want_starts);
        assert (result.exc == want_exc);
      end
    end
  end

  always_comb begin
    if (rst_n && tracking && edges == 4'(LAT_TLV_ENGINE)) begin
      cover (result.exc == EXC_NONE && starts[BYTES-1]);
      cover (result.exc == EXC_TLV_LENGTH && starts[BYTES-1]);
      cover (result.exc == EXC_TLV_LIMIT && starts == '1);
      cover (result.exc == EXC_NONE && !advance && age == 4'd7);
    end
  end

endmodule
