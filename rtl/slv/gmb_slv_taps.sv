// Solver tap writer and commit

module gmb_slv_taps
  import gmb_slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    seq_taps_start,
    input logic                    seq_taps_kill,
    input logic [SlvTapsWidth-1:0] job_taps,
    input logic [SlvLineWidth-1:0] job_line,
    input logic [ SlvGenWidth-1:0] job_gen,

    output logic [SlvWordWidth-1:0] taps_data_index,
    input  fp_t                     data_taps_work,

    output logic                               taps_seq_cond,
    output logic signed [SlvTapScaleWidth-1:0] taps_seq_scale,

    output logic                        slv_teq_tap_valid,
    output logic [    SlvLineWidth-1:0] slv_teq_tap_line,
    output logic [    SlvWordWidth-1:0] slv_teq_tap_index,
    output logic [SlvTapValueWidth-1:0] slv_teq_tap_value,
    output logic                        slv_teq_commit,
    output logic [    SlvLineWidth-1:0] slv_teq_commit_line,
    output logic [     SlvGenWidth-1:0] slv_teq_commit_gen
);

  localparam int unsigned ConvertLatency = 2;
  localparam logic signed [SlvTapScaleWidth-1:0] ScaleOffset =
      SlvTapScaleWidth'(FpBias + SlvTapTopExp);

  typedef enum logic [2:0] {
    TAPS_IDLE,
    TAPS_SCAN,
    TAPS_DECIDE,
    TAPS_CONVERT,
    TAPS_DRAIN,
    TAPS_COMMIT
  } state_e;

  state_e                             state_q;
  logic        [    SlvWordWidth-1:0] index_q;
  logic                               bad_q;
  logic                               nonzero_q;
  logic        [         FpWidth-2:0] largest_q;
  logic signed [SlvTapScaleWidth-1:0] scale_q;
  logic        [    SlvWordWidth-1:0] out_index_q   [ConvertLatency];
  logic                               last_index;
  logic                               in_range;
  fp_t                                tap_input;
  logic                               convert_valid;
  logic                               out_valid;
  logic        [SlvTapValueWidth-1:0] out_tap;

  assign taps_data_index = index_q;
  assign last_index = (index_q == SlvWordWidth'(SlvTapsMax - 1));
  assign in_range = ({1'b0, index_q} < job_taps);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= TAPS_IDLE;
      index_q   <= '0;
      bad_q     <= 1'b0;
      nonzero_q <= 1'b0;
      largest_q <= '0;
      scale_q   <= '0;
    end else if (seq_taps_kill) begin
      state_q <= TAPS_IDLE;
    end else begin
      case (state_q)
        TAPS_IDLE: begin
          if (seq_taps_start) begin
            state_q   <= TAPS_SCAN;
            index_q   <= '0;
            bad_q     <= 1'b0;
            nonzero_q <= 1'b0;
            largest_q <= '0;
          end
        end

        // Largest magnitude over w_0 .. w_(L-1)
        TAPS_SCAN: begin
          bad_q     <= bad_q || !fp_is_finite(data_taps_work[FpWidth-2:0]);
          nonzero_q <= nonzero_q || !fp_is_zero(data_taps_work[FpWidth-2:0]);
          if (data_taps_work[FpWidth-2:0] > largest_q) begin
            largest_q <= data_taps_work[FpWidth-2:0];
          end
          if (({1'b0, index_q} + 1'b1) == job_taps) begin
            state_q <= TAPS_DECIDE;
          end
          index_q <= index_q + SlvWordWidth'(1);
        end

        TAPS_DECIDE: begin
          scale_q <= ScaleOffset - SlvTapScaleWidth'(largest_q[FpWidth-2-:FpExpWidth]);
          index_q <= '0;
          state_q <= (bad_q || !nonzero_q) ? TAPS_IDLE : TAPS_CONVERT;
        end

        TAPS_CONVERT: begin
          index_q <= index_q + SlvWordWidth'(1);
          if (last_index) begin
            state_q <= TAPS_DRAIN;
          end
        end

        TAPS_DRAIN: begin
          if (out_valid && (out_index_q[ConvertLatency-1] == SlvWordWidth'(SlvTapsMax - 1))) begin
            state_q <= TAPS_COMMIT;
          end
        end

        default: state_q <= TAPS_IDLE;
      endcase
    end
  end

  assign taps_seq_cond = (state_q == TAPS_DECIDE) && (bad_q || !nonzero_q);
  assign taps_seq_scale = scale_q;

  // Taps at and above L are written as zero
  assign convert_valid = (state_q == TAPS_CONVERT) && !seq_taps_kill;
  assign tap_input = in_range ? data_taps_work : FpPosZero;

  gmb_fp_to_int18 u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (convert_valid),
      .in_a     (tap_input),
      .in_scale (scale_q),
      .out_valid(out_valid),
      .out_tap  (out_tap)
  );

  always_ff @(posedge clk) begin
    out_index_q[0] <= index_q;
    for (int stage = 1; stage < ConvertLatency; stage++) begin
      out_index_q[stage] <= out_index_q[stage-1];
    end
  end

  // A write still in the converter when the job is killed is dropped here
  assign slv_teq_tap_valid = out_valid && ((state_q == TAPS_CONVERT) || (state_q == TAPS_DRAIN));
  assign slv_teq_tap_line = job_line;
  assign slv_teq_tap_index = out_index_q[ConvertLatency-1];
  assign slv_teq_tap_value = out_tap;
  assign slv_teq_commit = (state_q == TAPS_COMMIT);
  assign slv_teq_commit_line = job_line;
  assign slv_teq_commit_gen = job_gen;

endmodule
