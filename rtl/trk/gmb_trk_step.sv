// Step sequencer of the loop update
//
// One update at a time walks through the steps of trk_step_e. The steps that
// wait for the phase CORDIC or the multiplier move on at their done pulse, and
// the per-pilot steps visit pilot 0, then pilot 1, skipping a pilot that takes
// no part. A record without work returns to idle at once.

module gmb_trk_step
  import gmb_trk_pkg::*;
#(
    parameter  int unsigned NUM_LINES      = 1,
    localparam int unsigned LineIndexWidth = (NUM_LINES > 1) ? $clog2(NUM_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                      record_take,
    input logic                      record_work,
    input logic [LineIndexWidth-1:0] record_line,

    input logic [PilotsMax-1:0] take,
    input logic                 start,
    input logic                 phase_done,
    input logic                 mul_start,
    input logic                 mul_done,

    output trk_step_e                      seq_q,
    output logic      [LineIndexWidth-1:0] work_line_q,
    output logic                           work_pilot_q
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q        <= SqIdle;
      work_line_q  <= '0;
      work_pilot_q <= 1'b0;
    end else begin
      unique case (seq_q)
        SqIdle: begin
          if (record_take) begin
            work_line_q  <= record_line;
            work_pilot_q <= 1'b0;
            if (record_work) begin
              seq_q <= SqPhase;
            end
          end
        end
        SqPhase: begin
          if (take == '0) begin
            seq_q <= SqIdle;
          end else if (take[work_pilot_q]) begin
            seq_q <= SqPhaseWait;
          end else if (work_pilot_q) begin
            seq_q <= SqPredict;
          end else begin
            work_pilot_q <= 1'b1;
          end
        end
        SqPhaseWait: begin
          if (phase_done) begin
            if (work_pilot_q) begin
              seq_q <= SqPredict;
            end else begin
              work_pilot_q <= 1'b1;
              seq_q <= SqPhase;
            end
          end
        end
        SqPredict: begin
          work_pilot_q <= 1'b0;
          seq_q <= SqPhaseOfTiming;
        end
        SqPhaseOfTiming: begin
          if (take[work_pilot_q]) begin
            seq_q <= SqPhaseOfTimingWait;
          end else if (work_pilot_q) begin
            seq_q <= SqReference;
          end else begin
            work_pilot_q <= 1'b1;
          end
        end
        SqPhaseOfTimingWait: begin
          if (mul_done) begin
            if (work_pilot_q) begin
              seq_q <= SqReference;
            end else begin
              work_pilot_q <= 1'b1;
              seq_q <= SqPhaseOfTiming;
            end
          end
        end
        SqReference: seq_q <= SqResidual;
        SqResidual: begin
          work_pilot_q <= 1'b0;
          seq_q <= SqError;
        end
        SqError: begin
          if (take[work_pilot_q]) begin
            seq_q <= SqErrorWait;
          end else if (work_pilot_q) begin
            seq_q <= SqMix;
          end else begin
            work_pilot_q <= 1'b1;
          end
        end
        SqErrorWait: begin
          if (mul_done) begin
            if (work_pilot_q) begin
              seq_q <= SqMix;
            end else begin
              work_pilot_q <= 1'b1;
              seq_q <= SqError;
            end
          end
        end
        SqMix: seq_q <= mul_start ? SqMixWait : SqTiming;
        SqMixWait: begin
          if (mul_done) begin
            seq_q <= SqTiming;
          end
        end
        SqTiming: seq_q <= SqClip;
        SqClip: seq_q <= SqIntegrate;
        SqIntegrate: seq_q <= (mul_start && !start) ? SqIntegrateWait : SqProportional;
        SqIntegrateWait: begin
          if (mul_done) begin
            seq_q <= SqProportional;
          end
        end
        SqProportional: seq_q <= mul_start ? SqProportionalWait : SqWord;
        SqProportionalWait: begin
          if (mul_done) begin
            seq_q <= SqWord;
          end
        end
        SqWord: seq_q <= SqGear;
        SqGear: seq_q <= SqLock;
        SqLock: seq_q <= SqAverage;
        SqAverage: seq_q <= SqAverageApply;
        SqAverageApply: seq_q <= SqRequest;
        SqRequest: seq_q <= SqWrite;
        default: seq_q <= SqIdle;
      endcase
    end
  end

endmodule
