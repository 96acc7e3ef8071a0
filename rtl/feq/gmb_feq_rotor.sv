// Rotor cosine and sine from the quarter-wave table
//
// The phase index splits into a quadrant and an offset j. The table is read
// twice per tone, at j and at 1024 - j, in the two cycles that one tone
// occupies, and the quadrant then picks and signs the two values. The result
// appears four cycles after start.

module gmb_feq_rotor
  import gmb_feq_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rotor_start,
    input  logic [PhaseWidth-1:0] rotor_phase,
    output logic [RotorWidth-1:0] rotor_cos,
    output logic [RotorWidth-1:0] rotor_sin
);

  localparam int unsigned OffsetWidth = PhaseWidth - QuadrantWidth;
  localparam logic [RotorRomIndexWidth-1:0] QuarterIndex = RotorRomIndexWidth'(1 << OffsetWidth);

  typedef enum logic [QuadrantWidth-1:0] {
    QUADRANT_FIRST,
    QUADRANT_SECOND,
    QUADRANT_THIRD,
    QUADRANT_FOURTH
  } quadrant_e;

  logic                               step_second_q;
  logic                               step_fold_q;
  logic                               step_done_q;
  logic      [RotorRomIndexWidth-1:0] rom_index_q;
  logic      [RotorRomIndexWidth-1:0] complement_q;
  logic      [     RotorRomWidth-1:0] rom_value;
  logic      [     RotorRomWidth-1:0] rom_value_q;
  logic      [     RotorRomWidth-1:0] sine_part_q;
  quadrant_e                          quadrant_q;
  quadrant_e                          quadrant_fold_q;
  logic      [        RotorWidth-1:0] sine_part;
  logic      [        RotorWidth-1:0] cosine_part;
  logic      [        RotorWidth-1:0] cos_q;
  logic      [        RotorWidth-1:0] sin_q;
  logic      [       OffsetWidth-1:0] phase_offset;

  assign phase_offset = rotor_phase[OffsetWidth-1:0];

  // Step flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_second_q <= 1'b0;
      step_fold_q   <= 1'b0;
      step_done_q   <= 1'b0;
    end else begin
      step_second_q <= rotor_start;
      step_fold_q   <= step_second_q;
      step_done_q   <= step_fold_q;
    end
  end

  // Table index, offset first, then its complement
  always_ff @(posedge clk) begin
    if (rotor_start) begin
      rom_index_q  <= RotorRomIndexWidth'(phase_offset);
      complement_q <= QuarterIndex - RotorRomIndexWidth'(phase_offset);
      quadrant_q   <= quadrant_e'(rotor_phase[PhaseWidth-1:OffsetWidth]);
    end else if (step_second_q) begin
      rom_index_q <= complement_q;
    end
  end

  gmb_feq_rotor_rom u_rom (
      .rom_index(rom_index_q),
      .rom_value(rom_value)
  );

  always_ff @(posedge clk) begin
    if (step_second_q || step_fold_q) begin
      rom_value_q <= rom_value;
    end
  end

  always_ff @(posedge clk) begin
    if (step_fold_q) begin
      sine_part_q     <= rom_value_q;
      quadrant_fold_q <= quadrant_q;
    end
  end

  // Quadrant fold
  assign sine_part   = RotorWidth'(sine_part_q);
  assign cosine_part = RotorWidth'(rom_value_q);

  always_ff @(posedge clk) begin
    if (step_done_q) begin
      unique case (quadrant_fold_q)
        QUADRANT_FIRST: begin
          cos_q <= cosine_part;
          sin_q <= sine_part;
        end
        QUADRANT_SECOND: begin
          cos_q <= -sine_part;
          sin_q <= cosine_part;
        end
        QUADRANT_THIRD: begin
          cos_q <= -cosine_part;
          sin_q <= -sine_part;
        end
        default: begin
          cos_q <= sine_part;
          sin_q <= -cosine_part;
        end
      endcase
    end
  end

  assign rotor_cos = cos_q;
  assign rotor_sin = sin_q;

endmodule
