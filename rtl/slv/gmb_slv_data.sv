// Solver storage and operand fetch
//
// The matrices sit in four one-float RAM banks, and the vectors, the row
// buffer and the converted correlations in flops. A word issued at stage 0
// reads the RAM, picks its two operands, base and scale at stage 1 and hands
// them to the lanes at stage 2. Results come back as lane words (products at
// stage 6, sums at stage 10) or as single dot results, which are written one
// stage after the post multiplier.

module gmb_slv_data
  import gmb_slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input slv_pass_t seq_data_pass,

    input  slv_issue_t issue_data_word_s0,
    output logic       data_issue_stall,

    output logic     data_lanes_valid_s2,
    output fp_word_t data_lanes_a_s2,
    output fp_word_t data_lanes_b_s2,
    output slv_tag_t data_lanes_tag_s2,

    input  logic     [SlvWordWidth-1:0] lanes_data_x_word_s5,
    output fp_word_t                    data_lanes_x_s5,

    input logic     lanes_data_product_valid_s6,
    input fp_word_t lanes_data_product_s6,
    input slv_tag_t lanes_data_tag_s6,
    input logic     lanes_data_sum_valid_s10,
    input fp_word_t lanes_data_sum_s10,
    input slv_tag_t lanes_data_tag_s10,
    input logic     lanes_data_dot_valid_s28,
    input fp_t      lanes_data_dot_s28,
    input slv_tag_t lanes_data_tag_s28,

    // Converted correlations
    input logic            cor_data_valid,
    input slv_cor_target_e cor_data_target,
    input slv_index_t      cor_data_index,
    input fp_t             cor_data_value,

    // Sequencer access
    input  logic                    seq_data_write_work,
    input  logic                    seq_data_write_rcp,
    input  logic [SlvElemWidth-1:0] seq_data_index,
    input  fp_t                     seq_data_value,
    input  logic                    seq_data_b_start,
    input  logic                    seq_data_b_keep,
    input  logic                    seq_data_b_best,
    output fp_t                     data_seq_work,
    output fp_t                     data_seq_rcp,
    output fp_t                     data_seq_dot,
    output fp_t                     data_seq_base,

    input  logic [SlvWordWidth-1:0] taps_data_index,
    output fp_t                     data_taps_work
);

  localparam int unsigned StartExponent = FpBias;
  localparam int unsigned StartShift = FpFracWidth - SlvElemWidth;

  slv_pass_e                     kind;

  // Matrix RAM
  logic       [    SlvLanes-1:0] bank_enable;
  logic                          bank_write;
  slv_addr_t                     bank_addr;
  fp_word_t                      bank_rdata;
  logic                          ram_read_s0;

  // Vectors
  fp_t                           ryy_q            [  SlvTapsMax];
  fp_t                           rxx_q            [SlvWindowMax];
  fp_t                           rcp_g_q          [  SlvTapsMax];
  fp_t                           rcp_r_q          [SlvWindowMax];
  fp_t                           work_q           [SlvWindowMax];
  fp_t                           b_q              [SlvWindowMax];
  fp_t                           b_prev_q         [SlvWindowMax];
  fp_t                           b_best_q         [SlvWindowMax];
  fp_t                           row_q            [SlvWindowMax];

  // Cross-correlation RAM
  logic                          cross_enable;
  logic                          cross_write;
  slv_index_t                    cross_addr;
  fp_t                           cross_rdata;

  // Fetch
  slv_issue_t                    word_s1_q;
  logic       [SlvWordWidth-1:0] word_index;
  fp_word_t                      work_word;
  fp_word_t                      b_word;
  fp_word_t                      b_prev_word;
  fp_word_t                      rxx_word;
  fp_word_t                      row_word;
  fp_word_t                      b_low_word;
  fp_word_t                      b_high_word;
  fp_word_t                      b_shifted;
  fp_t                           b_element;
  fp_word_t                      operand_a;
  fp_word_t                      operand_b;
  fp_t                           base;
  fp_t                           scale;
  slv_tag_t                      tag_s1;

  // Write-back of dot results
  logic                          wb_valid_q;
  fp_t                           wb_value_q;
  slv_tag_t                      wb_tag_q;
  logic                          wb_ram;
  logic                          dot_to_ram;
  logic                          dot_to_work;
  logic                          dot_to_sequencer;
  fp_t                           dot_q;
  fp_t                           dot_base_q;

  logic                          product_to_b;
  logic                          product_to_work;
  logic                          sum_to_work;
  logic       [SlvWordWidth-1:0] sum_word;

  function automatic fp_word_t read_word(input fp_t vector[SlvWindowMax],
                                         input logic [SlvWordWidth-1:0] index);
    fp_word_t value;
    for (int lane = 0; lane < SlvLanes; lane++) begin
      value[lane] = vector[{index, 2'(lane)}];
    end
    return value;
  endfunction

  assign kind = seq_data_pass.kind;

  // A dot write-back takes the RAM port in the cycle that the issue left free
  assign wb_ram = wb_valid_q && dot_to_ram;
  assign ram_read_s0 = issue_data_word_s0.valid && pass_reads_ram(kind);
  assign bank_write = wb_ram;
  assign bank_addr = wb_ram ? wb_tag_q.dest_addr : issue_data_word_s0.ram_addr;

  // The enables are gated by the reset itself. Before the first reset edge the
  // issue and write-back flops can hold any value, and these RAMs are not a
  // power of two deep, so an address could lie past their end.
  always_comb begin
    for (int bank = 0; bank < SlvLanes; bank++) begin
      bank_enable[bank] = rst_n && (ram_read_s0 || (wb_ram && (wb_tag_q.dest_bank == 2'(bank))));
    end
  end

  for (genvar bank = 0; bank < SlvLanes; bank++) begin : g_bank
    gmb_ram_sp #(
        .DEPTH(SlvMatDepth),
        .WIDTH(FpWidth)
    ) u_bank (
        .clk      (clk),
        .ram_en   (bank_enable[bank]),
        .ram_we   (bank_write),
        .ram_addr (bank_addr),
        .ram_wdata(wb_value_q),
        .ram_rdata(bank_rdata[bank])
    );
  end

  assign dot_to_ram = (kind == PASS_CHOL_OFF) || (kind == PASS_Z) || (kind == PASS_RDELTA);
  assign dot_to_work = (kind == PASS_FWD) || (kind == PASS_AUTO)
      || ((kind == PASS_RDELTA) && wb_tag_q.dest_diag);
  assign dot_to_sequencer = (kind == PASS_CHOL_DIAG) || (kind == PASS_SUM)
      || (kind == PASS_NORM) || (kind == PASS_XQ);
  assign data_issue_stall = lanes_data_dot_valid_s28 && dot_to_ram;

  // Stage 1 operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_s1_q <= '0;
    end else begin
      word_s1_q <= issue_data_word_s0;
    end
  end

  assign word_index = word_s1_q.word[SlvWordWidth-1:0];
  assign work_word = read_word(work_q, word_index);
  assign b_word = read_word(b_q, word_index);
  assign b_prev_word = read_word(b_prev_q, word_index);
  assign rxx_word = read_word(rxx_q, word_index);
  assign row_word = read_word(row_q, word_index);
  assign b_element = seq_data_pass.use_best ? b_best_q[word_s1_q.word] : b_q[word_s1_q.word];

  // b from any element offset, as two words and a rotation
  assign b_low_word = read_word(b_q, word_s1_q.offset[SlvElemWidth-1:2]);
  assign b_high_word = read_word(b_q, word_s1_q.offset[SlvElemWidth-1:2] + SlvWordWidth'(1));

  always_comb begin
    fp_t [2*SlvLanes-1:0] pair;
    pair = {b_high_word, b_low_word};
    for (int lane = 0; lane < SlvLanes; lane++) begin
      b_shifted[lane] = pair[32'(word_s1_q.offset[1:0])+lane];
    end
  end

  always_comb begin
    operand_a = bank_rdata;
    operand_b = row_word;
    case (kind)
      PASS_CHOL_DIAG: operand_b = bank_rdata;
      PASS_FWD: operand_b = work_word;
      PASS_BACK, PASS_SCALE_B, PASS_TAU_B, PASS_RESID:
      operand_b = {SlvLanes{seq_data_pass.broadcast}};
      PASS_SUM: begin
        operand_a = work_word;
        operand_b = {SlvLanes{FpOne}};
      end
      PASS_NORM: begin
        operand_a = work_word;
        operand_b = work_word;
      end
      PASS_AUTO: begin
        operand_a = b_word;
        operand_b = b_shifted;
      end
      PASS_XQ: begin
        operand_a = rxx_word;
        operand_b = work_word;
      end
      PASS_U: operand_b = {SlvLanes{b_element}};
      default: ;
    endcase

    if (kind == PASS_SCALE_B) begin
      operand_a = work_word;
    end else if (kind == PASS_TAU_B) begin
      operand_a = b_word;
    end else if (kind == PASS_RESID) begin
      operand_a = b_prev_word;
    end

    // A masked lane multiplies -0 by +0, and adding that -0 leaves every sum as it was
    for (int lane = 0; lane < SlvLanes; lane++) begin
      if (!word_s1_q.mask[lane]) begin
        operand_a[lane] = FpNegZero;
        operand_b[lane] = FpPosZero;
      end
    end
  end

  always_comb begin
    base  = FpNegZero;
    scale = FpOne;
    case (kind)
      PASS_CHOL_DIAG, PASS_CHOL_OFF: begin
        base = seq_data_pass.matrix_g ? ryy_q[word_s1_q.base_index[SlvWordWidth-1:0]]
            : bank_rdata[word_s1_q.base_lane];
        if (kind == PASS_CHOL_OFF) begin
          scale = seq_data_pass.matrix_g ? rcp_g_q[word_s1_q.scale_index[SlvWordWidth-1:0]]
              : rcp_r_q[word_s1_q.scale_index];
        end
      end
      PASS_Z: begin
        base  = cross_rdata;
        scale = rcp_g_q[word_s1_q.scale_index[SlvWordWidth-1:0]];
      end
      PASS_RDELTA: base = rxx_q[word_s1_q.base_index[SlvElemWidth-1:0]];
      PASS_FWD: begin
        base  = b_q[word_s1_q.base_index[SlvElemWidth-1:0]];
        scale = rcp_r_q[word_s1_q.scale_index];
      end
      PASS_AUTO: scale = word_s1_q.scale_two ? FpTwo : FpOne;
      default: ;
    endcase
  end

  always_comb begin
    tag_s1.slot      = word_s1_q.slot;
    tag_s1.first     = word_s1_q.first;
    tag_s1.last      = word_s1_q.last;
    tag_s1.word      = word_s1_q.word;
    tag_s1.mask      = word_s1_q.mask;
    tag_s1.dest_elem = word_s1_q.dest_elem;
    tag_s1.dest_addr = word_s1_q.dest_addr;
    tag_s1.dest_bank = word_s1_q.dest_bank;
    tag_s1.dest_diag = word_s1_q.dest_diag;
    tag_s1.base      = base;
    tag_s1.scale     = scale;
  end

  // Row buffer
  always_ff @(posedge clk) begin
    if (word_s1_q.valid && (pass_is_load(kind) || (kind == PASS_CHOL_DIAG))) begin
      for (int lane = 0; lane < SlvLanes; lane++) begin
        row_q[{word_index, 2'(lane)}] <= bank_rdata[lane];
      end
    end
  end

  // Stage 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_lanes_valid_s2 <= 1'b0;
    end else begin
      data_lanes_valid_s2 <= word_s1_q.valid && !pass_is_load(kind);
    end
  end

  always_ff @(posedge clk) begin
    if (word_s1_q.valid) begin
      data_lanes_a_s2   <= operand_a;
      data_lanes_b_s2   <= operand_b;
      data_lanes_tag_s2 <= tag_s1;
    end
  end

  assign data_lanes_x_s5 = read_word(work_q, lanes_data_x_word_s5);

  // Dot write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= lanes_data_dot_valid_s28;
    end
  end

  always_ff @(posedge clk) begin
    if (lanes_data_dot_valid_s28) begin
      wb_value_q <= lanes_data_dot_s28;
      wb_tag_q   <= lanes_data_tag_s28;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_valid_q && dot_to_sequencer) begin
      dot_q      <= wb_value_q;
      dot_base_q <= wb_tag_q.base;
    end
  end

  assign data_seq_dot = dot_q;
  assign data_seq_base = dot_base_q;

  // Work vector and b
  assign product_to_b = lanes_data_product_valid_s6 && (kind == PASS_SCALE_B);
  assign product_to_work = lanes_data_product_valid_s6 && (kind == PASS_TAU_B);
  assign sum_to_work = lanes_data_sum_valid_s10;
  assign sum_word = (kind == PASS_U) ? lanes_data_tag_s10.dest_elem[SlvWordWidth-1:0]
      : lanes_data_tag_s10.word[SlvWordWidth-1:0];

  always_ff @(posedge clk) begin
    if (sum_to_work) begin
      for (int lane = 0; lane < SlvLanes; lane++) begin
        if (lanes_data_tag_s10.mask[lane]) begin
          work_q[{sum_word, 2'(lane)}] <= lanes_data_sum_s10[lane];
        end
      end
    end else if (product_to_work) begin
      for (int lane = 0; lane < SlvLanes; lane++) begin
        if (lanes_data_tag_s6.mask[lane]) begin
          work_q[{
            lanes_data_tag_s6.word[SlvWordWidth-1:0], 2'(lane)
          }] <= lanes_data_product_s6[lane];
        end
      end
    end else if (wb_valid_q && dot_to_work) begin
      work_q[wb_tag_q.dest_elem] <= wb_value_q;
    end else if (seq_data_write_work) begin
      work_q[seq_data_index] <= seq_data_value;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_data_b_start) begin
      for (int index = 0; index < SlvWindowMax; index++) begin
        b_q[index] <= {1'b0, FpExpWidth'(StartExponent), FpFracWidth'(index << StartShift)};
      end
    end else if (product_to_b) begin
      for (int lane = 0; lane < SlvLanes; lane++) begin
        if (lanes_data_tag_s6.mask[lane]) begin
          b_q[{lanes_data_tag_s6.word[SlvWordWidth-1:0], 2'(lane)}] <= lanes_data_product_s6[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_data_b_keep) begin
      b_prev_q <= b_q;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_data_b_best) begin
      b_best_q <= b_q;
    end
  end

  // Reciprocals of the two factors
  always_ff @(posedge clk) begin
    if (seq_data_write_rcp) begin
      if (seq_data_pass.matrix_g) begin
        rcp_g_q[seq_data_index[SlvWordWidth-1:0]] <= seq_data_value;
      end else begin
        rcp_r_q[seq_data_index] <= seq_data_value;
      end
    end
  end

  // Correlations
  always_ff @(posedge clk) begin
    if (cor_data_valid) begin
      case (cor_data_target)
        COR_RYY: ryy_q[cor_data_index[SlvWordWidth-1:0]] <= cor_data_value;
        COR_RXX: rxx_q[cor_data_index[SlvElemWidth-1:0]] <= cor_data_value;
        default: ;
      endcase
    end
  end

  // c is read at stage 0 of a Z pass, one word per issue, and written only by the conversion
  assign cross_write  = cor_data_valid && (cor_data_target == COR_CROSS);
  assign cross_enable = rst_n && (cross_write || (issue_data_word_s0.valid && (kind == PASS_Z)));
  assign cross_addr   = cross_write ? cor_data_index : issue_data_word_s0.base_index;

  gmb_ram_sp #(
      .DEPTH(SlvCrossLagsMax),
      .WIDTH(FpWidth)
  ) u_cross (
      .clk      (clk),
      .ram_en   (cross_enable),
      .ram_we   (cross_write),
      .ram_addr (cross_addr),
      .ram_wdata(cor_data_value),
      .ram_rdata(cross_rdata)
  );

  // Fields that other stages use
  logic unused_fields;
  assign unused_fields = ^{
    seq_data_pass.row,
    seq_data_pass.size,
    seq_data_pass.delay,
    word_s1_q.ram_addr,
    lanes_data_tag_s6.slot,
    lanes_data_tag_s6.first,
    lanes_data_tag_s6.last,
    lanes_data_tag_s6.dest_elem,
    lanes_data_tag_s6.dest_addr,
    lanes_data_tag_s6.dest_bank,
    lanes_data_tag_s6.dest_diag,
    lanes_data_tag_s6.base,
    lanes_data_tag_s6.scale,
    lanes_data_tag_s10.slot,
    lanes_data_tag_s10.first,
    lanes_data_tag_s10.last,
    lanes_data_tag_s10.dest_addr,
    lanes_data_tag_s10.dest_bank,
    lanes_data_tag_s10.dest_diag,
    lanes_data_tag_s10.base,
    lanes_data_tag_s10.scale,
    wb_tag_q.slot,
    wb_tag_q.first,
    wb_tag_q.last,
    wb_tag_q.word,
    wb_tag_q.mask,
    wb_tag_q.scale
  };

  assign data_seq_work = work_q[seq_data_index];
  assign data_seq_rcp = seq_data_pass.matrix_g ? rcp_g_q[seq_data_index[SlvWordWidth-1:0]]
      : rcp_r_q[seq_data_index];
  assign data_taps_work = work_q[{2'b00, taps_data_index}];

endmodule
