// Reciprocal of the training average's power
//
// Q is brought to an 18-bit Qn with its top bit set, a 256-entry table gives
// a seed good to about 9 bits, and one Newton step takes it to about 15.
// R1 approximates 2^34 / Qn and leaves eleven cycles after Q, with q, the
// bit length of Q, beside it.

module gmb_feq_recip
  import gmb_feq_pkg::*;
#(
    parameter  int unsigned Q_WIDTH    = 36,
    localparam int unsigned NormWidth  = 18,
    localparam int unsigned SeedWidth  = 17,
    localparam int unsigned RecipWidth = 18
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      recip_start,
    input  logic [       Q_WIDTH-1:0] recip_q,
    output logic [    RecipWidth-1:0] recip_value,
    output logic [BitLengthWidth-1:0] recip_length
);

  localparam int unsigned IndexWidth = 8;
  localparam int unsigned FracBits = NormWidth - 1;
  localparam int unsigned IndexLow = FracBits - IndexWidth;
  localparam int unsigned ProductWidth = NormWidth + 1 + SeedWidth + 1;
  localparam int unsigned TwoPoint = 2 * FracBits + 1;
  localparam int unsigned StageEstimate = 3;
  localparam int unsigned StageNewton = StageEstimate + 4;
  localparam int unsigned Latency = StageNewton + 4;

  logic [         Latency:1] valid_q;
  logic [       Q_WIDTH-1:0] q_value_q;
  logic [BitLengthWidth-1:0] length_q         [                Latency:1];
  logic [     NormWidth-1:0] norm_q;
  logic [     SeedWidth-1:0] seed;
  logic [     SeedWidth-1:0] seed_q           [StageNewton:StageEstimate];
  logic [     NormWidth-1:0] norm_hold_q;
  logic [  ProductWidth-1:0] product_estimate;
  logic [  ProductWidth-1:0] product_newton;
  logic [  ProductWidth-1:0] correction_wide;
  logic [     NormWidth-1:0] correction;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], recip_start};
    end
  end

  // Bit length
  always_ff @(posedge clk) begin
    if (recip_start) begin
      q_value_q   <= recip_q;
      length_q[1] <= bit_length(BitLengthInWidth'(recip_q));
    end
  end

  for (genvar stage = 2; stage <= Latency; stage++) begin : g_length
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        length_q[stage] <= length_q[stage-1];
      end
    end
  end

  // Normalized to 1.17
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      norm_q <= NormWidth'(q_value_q >> (length_q[1] - BitLengthWidth'(NormWidth)));
    end
  end

  // Seed
  gmb_feq_recip_rom u_rom (
      .rom_index(norm_q[IndexLow+:IndexWidth]),
      .rom_value(seed)
  );

  always_ff @(posedge clk) begin
    if (valid_q[StageEstimate-1]) begin
      seed_q[StageEstimate] <= seed;
      norm_hold_q           <= norm_q;
    end
  end

  for (genvar stage = StageEstimate + 1; stage <= StageNewton; stage++) begin : g_seed
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        seed_q[stage] <= seed_q[stage-1];
      end
    end
  end

  // Newton step: V = (2^35 - Qn R0) >> 17, then R1 = (R0 V) >> 17
  gmb_feq_mul #(
      .A_WIDTH(NormWidth + 1),
      .B_WIDTH(SeedWidth + 1)
  ) u_mul_estimate (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageEstimate]),
      .mul_a      ({1'b0, norm_hold_q}),
      .mul_b      ({1'b0, seed_q[StageEstimate]}),
      .mul_product(product_estimate)
  );

  assign correction_wide = (ProductWidth'(1) << TwoPoint) - product_estimate;
  assign correction = NormWidth'(correction_wide >> FracBits);

  gmb_feq_mul #(
      .A_WIDTH(NormWidth + 1),
      .B_WIDTH(SeedWidth + 1)
  ) u_mul_newton (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_start  (valid_q[StageNewton]),
      .mul_a      ({1'b0, correction}),
      .mul_b      ({1'b0, seed_q[StageNewton]}),
      .mul_product(product_newton)
  );

  assign recip_value  = RecipWidth'(product_newton >> FracBits);
  assign recip_length = length_q[Latency];

endmodule
