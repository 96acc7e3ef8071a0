// Solver lanes
//
// Four multiply lanes feed four add lanes. In a dot pass each add lane keeps
// the running sum of its slot by taking its own output back four cycles
// later, and on the last word the tree adds the lane sums pairwise and then
// together. The post adder and multiplier take the base and the reciprocal,
// and the sequencer borrows them, the divider and the square root for its
// scalar steps while no pass runs.

module gmb_slv_lanes
  import gmb_slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slv_pass_e pass_kind,

    input logic     data_lanes_valid_s2,
    input fp_word_t data_lanes_a_s2,
    input fp_word_t data_lanes_b_s2,
    input slv_tag_t data_lanes_tag_s2,

    output logic     [SlvWordWidth-1:0] lanes_data_x_word_s5,
    input  fp_word_t                    data_lanes_x_s5,

    input  logic        seq_lanes_scalar_valid,
    input  slv_scalar_e seq_lanes_scalar_op,
    input  fp_t         seq_lanes_scalar_a,
    input  fp_t         seq_lanes_scalar_b,
    output logic        lanes_seq_scalar_valid,
    output fp_t         lanes_seq_scalar_result,

    output logic     lanes_data_product_valid_s6,
    output fp_word_t lanes_data_product_s6,
    output slv_tag_t lanes_data_tag_s6,

    output logic     lanes_data_sum_valid_s10,
    output fp_word_t lanes_data_sum_s10,
    output slv_tag_t lanes_data_tag_s10,

    output logic     lanes_data_dot_valid_s28,
    output fp_t      lanes_data_dot_s28,
    output slv_tag_t lanes_data_tag_s28
);

  localparam int unsigned FirstStage = 3;
  localparam int unsigned LastStage = 28;
  localparam int unsigned MulOut = 6;
  localparam int unsigned AddOut = 10;
  localparam int unsigned TreeOut = 18;
  localparam int unsigned PostAddOut = 23;
  localparam int unsigned PostLatency = 4;
  localparam int unsigned PostUnitLatency = PostLatency + 1;

  logic     [LastStage:FirstStage] valid_q;
  slv_tag_t                        tag_q              [FirstStage:LastStage];

  logic                            ring;
  logic                            multiply;
  logic     [        SlvLanes-1:0] product_valid;
  fp_word_t                        product;
  logic                            add_valid;
  fp_word_t                        add_a;
  fp_word_t                        add_b;
  logic     [        SlvLanes-1:0] sum_valid;
  fp_word_t                        sum;
  fp_word_t [        SlvSlots-1:0] accumulator_q;
  logic                            bypass_q;
  fp_word_t                        held_q;
  logic                            mode_ring_q;
  logic                            mode_dot_q;
  logic                            mode_update_q;
  logic                            mode_back_q;
  logic                            mode_resid_q;
  logic                            mode_product_q;
  logic                            mode_sum_q;
  logic                            mode_subtract_q;
  logic                            unused_lane_valids;

  // Tree and post units
  logic                            tree_valid;
  logic                            tree_low_valid;
  logic                            tree_high_valid;
  fp_t                             tree_low;
  fp_t                             tree_high;
  logic                            tree_valid_s18;
  fp_t                             tree_sum_s18;
  logic                            post_add_in_valid;
  logic                            post_add_valid_q;
  fp_t                             post_add_a;
  fp_t                             post_add_b;
  logic                            post_add_valid;
  fp_t                             post_add_result;
  logic                            post_mul_in_valid;
  logic                            post_mul_valid_q;
  fp_t                             post_mul_a;
  fp_t                             post_mul_b;
  logic                            post_mul_valid;
  fp_t                             post_mul_result;
  logic     [ PostUnitLatency-1:0] add_scalar_q;
  logic     [ PostUnitLatency-1:0] mul_scalar_q;
  logic                            scalar_add;
  logic                            scalar_mul;
  logic                            div_valid;
  fp_t                             div_result;
  logic                            sqrt_valid;
  fp_t                             sqrt_result;

  assign multiply = !pass_is_load(pass_kind);

  // Pass modes, registered because the kind settles long before its first word
  // reaches the adders and stays until its last word has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_ring_q     <= 1'b0;
      mode_dot_q      <= 1'b0;
      mode_update_q   <= 1'b0;
      mode_back_q     <= 1'b0;
      mode_resid_q    <= 1'b0;
      mode_product_q  <= 1'b0;
      mode_sum_q      <= 1'b0;
      mode_subtract_q <= 1'b0;
    end else begin
      mode_ring_q     <= pass_is_ring(pass_kind);
      mode_dot_q      <= pass_is_dot(pass_kind);
      mode_update_q   <= pass_is_update(pass_kind);
      mode_back_q     <= (pass_kind == PASS_BACK);
      mode_resid_q    <= (pass_kind == PASS_RESID);
      mode_product_q  <= pass_is_product(pass_kind);
      mode_sum_q      <= (pass_kind == PASS_U);
      mode_subtract_q <= pass_subtracts_base(pass_kind);
    end
  end

  assign ring = mode_ring_q;

  // Tag pipeline
  // A word that ends at the multipliers drops out there, because a short
  // drain lets the next pass change the kind while it would still be in flight.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {
        valid_q[LastStage-1:MulOut+1],
        valid_q[MulOut] && add_valid,
        valid_q[MulOut-1:FirstStage],
        data_lanes_valid_s2
      };
    end
  end

  always_ff @(posedge clk) begin
    tag_q[FirstStage] <= data_lanes_tag_s2;
    for (int stage = FirstStage + 1; stage <= LastStage; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // Multiply lanes
  for (genvar lane = 0; lane < SlvLanes; lane++) begin : g_mul
    gmb_fp_mul u_mul (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (data_lanes_valid_s2 && multiply),
        .in_a      (data_lanes_a_s2[lane]),
        .in_b      (data_lanes_b_s2[lane]),
        .out_valid (product_valid[lane]),
        .out_result(product[lane])
    );
  end

  assign lanes_data_product_valid_s6 = valid_q[MulOut] && mode_product_q;
  assign lanes_data_product_s6 = product;
  assign lanes_data_tag_s6 = tag_q[MulOut];

  // Second operand of an update, read one stage ahead
  assign lanes_data_x_word_s5 = tag_q[MulOut-1].word[SlvWordWidth-1:0];

  // Add lanes
  // A slot's previous sum leaves the adder in the same cycle that its next word
  // arrives when the slot is issued every fourth cycle, and earlier after a
  // stall. We settle every other choice for the first operand one stage ahead
  // (the update operand, the zero of a first word, or the held sum), so that
  // only the adder output against that register is left in front of the adders.
  assign add_valid = valid_q[MulOut] && (ring || mode_update_q);

  always_ff @(posedge clk) begin
    if (valid_q[MulOut-1]) begin
      bypass_q <= ring && !tag_q[MulOut-1].first && valid_q[AddOut-1]
          && (tag_q[AddOut-1].slot == tag_q[MulOut-1].slot);
      for (int lane = 0; lane < SlvLanes; lane++) begin
        if (mode_back_q) begin
          held_q[lane] <= data_lanes_x_s5[lane];
        end else if (mode_resid_q) begin
          held_q[lane] <= {~data_lanes_x_s5[lane][FpWidth-1], data_lanes_x_s5[lane][FpWidth-2:0]};
        end else if (tag_q[MulOut-1].first) begin
          held_q[lane] <= FpPosZero;
        end else if (valid_q[AddOut] && (tag_q[AddOut].slot == tag_q[MulOut-1].slot)) begin
          held_q[lane] <= sum[lane];
        end else begin
          held_q[lane] <= accumulator_q[tag_q[MulOut-1].slot][lane];
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < SlvLanes; lane++) begin
      add_a[lane] = bypass_q ? sum[lane] : held_q[lane];
      add_b[lane] = {product[lane][FpWidth-1] ^ mode_back_q, product[lane][FpWidth-2:0]};
    end
  end

  for (genvar lane = 0; lane < SlvLanes; lane++) begin : g_add
    gmb_fp_add u_add (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (add_valid),
        .in_a      (add_a[lane]),
        .in_b      (add_b[lane]),
        .out_valid (sum_valid[lane]),
        .out_result(sum[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (valid_q[AddOut] && ring) begin
      accumulator_q[tag_q[AddOut].slot] <= sum;
    end
  end

  assign lanes_data_sum_valid_s10 = valid_q[AddOut]
      && (mode_update_q || (mode_sum_q && tag_q[AddOut].last));
  assign lanes_data_sum_s10 = sum;
  assign lanes_data_tag_s10 = tag_q[AddOut];

  // Tree, (s0 + s1) + (s2 + s3)
  assign tree_valid = valid_q[AddOut] && mode_dot_q && tag_q[AddOut].last;

  gmb_fp_add u_tree_low (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (tree_valid),
      .in_a      (sum[0]),
      .in_b      (sum[1]),
      .out_valid (tree_low_valid),
      .out_result(tree_low)
  );

  gmb_fp_add u_tree_high (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (tree_valid),
      .in_a      (sum[2]),
      .in_b      (sum[3]),
      .out_valid (tree_high_valid),
      .out_result(tree_high)
  );

  gmb_fp_add u_tree_top (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (tree_low_valid),
      .in_a      (tree_low),
      .in_b      (tree_high),
      .out_valid (tree_valid_s18),
      .out_result(tree_sum_s18)
  );

  // Post adder, base - dot or -0 + dot
  // Like the post multiplier, its operands are registered first.
  assign scalar_add = seq_lanes_scalar_valid && (seq_lanes_scalar_op == SCALAR_ADD);
  assign scalar_mul = seq_lanes_scalar_valid && (seq_lanes_scalar_op == SCALAR_MUL);
  assign post_add_in_valid = tree_valid_s18 || scalar_add;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_add_valid_q <= 1'b0;
    end else begin
      post_add_valid_q <= post_add_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (post_add_in_valid) begin
      if (scalar_add) begin
        post_add_a <= seq_lanes_scalar_a;
        post_add_b <= seq_lanes_scalar_b;
      end else if (mode_subtract_q) begin
        post_add_a <= tag_q[TreeOut].base;
        post_add_b <= {~tree_sum_s18[FpWidth-1], tree_sum_s18[FpWidth-2:0]};
      end else begin
        post_add_a <= FpNegZero;
        post_add_b <= tree_sum_s18;
      end
    end
  end

  gmb_fp_add u_post_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (post_add_valid_q),
      .in_a      (post_add_a),
      .in_b      (post_add_b),
      .out_valid (post_add_valid),
      .out_result(post_add_result)
  );

  // Post multiplier, by the reciprocal or 1.0
  // Its operands are registered first, because the multiplier's partial
  // products leave no room for the choice between a dot and a scalar step.
  assign post_mul_in_valid = (post_add_valid && !add_scalar_q[PostUnitLatency-1]) || scalar_mul;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_mul_valid_q <= 1'b0;
    end else begin
      post_mul_valid_q <= post_mul_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (post_mul_in_valid) begin
      post_mul_a <= scalar_mul ? seq_lanes_scalar_a : post_add_result;
      post_mul_b <= scalar_mul ? seq_lanes_scalar_b : tag_q[PostAddOut].scale;
    end
  end

  gmb_fp_mul u_post_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (post_mul_valid_q),
      .in_a      (post_mul_a),
      .in_b      (post_mul_b),
      .out_valid (post_mul_valid),
      .out_result(post_mul_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_scalar_q <= '0;
      mul_scalar_q <= '0;
    end else begin
      add_scalar_q <= {add_scalar_q[PostUnitLatency-2:0], scalar_add};
      mul_scalar_q <= {mul_scalar_q[PostUnitLatency-2:0], scalar_mul};
    end
  end

  assign lanes_data_dot_valid_s28 = post_mul_valid && !mul_scalar_q[PostUnitLatency-1];
  assign lanes_data_dot_s28 = post_mul_result;
  assign lanes_data_tag_s28 = tag_q[LastStage];

  // Divider and square root
  gmb_fp_div u_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (seq_lanes_scalar_valid && (seq_lanes_scalar_op == SCALAR_DIV)),
      .in_a      (seq_lanes_scalar_a),
      .in_b      (seq_lanes_scalar_b),
      .out_valid (div_valid),
      .out_result(div_result)
  );

  gmb_fp_sqrt u_sqrt (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (seq_lanes_scalar_valid && (seq_lanes_scalar_op == SCALAR_SQRT)),
      .in_a      (seq_lanes_scalar_a),
      .out_valid (sqrt_valid),
      .out_result(sqrt_result)
  );

  // Lane valids follow the tag pipeline
  assign unused_lane_valids = ^{product_valid, sum_valid, tree_high_valid};

  // Scalar results
  always_comb begin
    lanes_seq_scalar_valid  = 1'b1;
    lanes_seq_scalar_result = post_add_result;
    if (post_add_valid && add_scalar_q[PostUnitLatency-1]) begin
      lanes_seq_scalar_result = post_add_result;
    end else if (post_mul_valid && mul_scalar_q[PostUnitLatency-1]) begin
      lanes_seq_scalar_result = post_mul_result;
    end else if (div_valid) begin
      lanes_seq_scalar_result = div_result;
    end else if (sqrt_valid) begin
      lanes_seq_scalar_result = sqrt_result;
    end else begin
      lanes_seq_scalar_valid = 1'b0;
    end
  end

endmodule
