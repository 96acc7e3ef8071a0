// Reciprocal pipeline against the formula of the specification

module tb_vec_coef_recip
  import gmb_vec_pkg::*;
#(
    parameter int unsigned OPERANDS = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned error_count,
    output int unsigned check_count
);

  localparam int unsigned Latency = 14;
  localparam int unsigned TagWidth = 16;

  typedef struct {
    logic signed [31:0]  re;
    logic signed [31:0]  im;
    logic [TagWidth-1:0] tag;
    int unsigned         cycle;
  } operand_t;

  logic                       rst_n;
  logic                       in_valid;
  logic        [TagWidth-1:0] in_tag;
  logic signed [        31:0] in_re;
  logic signed [        31:0] in_im;
  logic                       out_valid;
  logic        [TagWidth-1:0] out_tag;
  logic                       out_r_valid;
  logic        [         5:0] out_r_exp;
  logic signed [        15:0] out_r_re;
  logic signed [        15:0] out_r_im;

  gmb_vec_recip #(
      .TAG_WIDTH(TagWidth)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .in_re      (in_re),
      .in_im      (in_im),
      .out_valid  (out_valid),
      .out_tag    (out_tag),
      .out_r_valid(out_r_valid),
      .out_r_exp  (out_r_exp),
      .out_r_re   (out_r_re),
      .out_r_im   (out_r_im)
  );

  operand_t    sent [$];
  int unsigned cycle;
  int unsigned issued;

  function automatic longint round_div(input longint u, input longint q);
    longint magnitude;
    magnitude = (u < 0) ? -u : u;
    magnitude = (2 * magnitude + q) / (2 * q);
    return (u < 0) ? -magnitude : magnitude;
  endfunction

  // Expected {valid, exponent, re, im} by the specification's steps
  function automatic logic [38:0] reference(input logic signed [31:0] re,
                                            input logic signed [31:0] im);
    longint a, b, m, an, bn, q, r_re, r_im;
    int n, s;
    if (re == 0 && im == 0) return '0;
    a = re;
    b = im;
    m = (a < 0) ? -a : a;
    if (((b < 0) ? -b : b) > m) m = (b < 0) ? -b : b;
    n = 0;
    while ((64'sd1 <<< n) <= m) n++;
    s = n - 15;
    an = (s >= 0) ? (a >>> s) : (a <<< -s);
    bn = (s >= 0) ? (b >>> s) : (b <<< -s);
    q = an * an + bn * bn;
    r_re = round_div(an * (64'sd1 <<< 28), q);
    r_im = round_div(-bn * (64'sd1 <<< 28), q);
    if (r_re > 16384 || r_re < -16384 || r_im > 16384 || r_im < -16384) begin
      error_count++;
      $error("recip: reference out of range for %0d %0d", re, im);
    end
    return {1'b1, 6'(28 + s), 16'(r_re), 16'(r_im)};
  endfunction

  function automatic logic signed [31:0] edge_value(input int unsigned pick);
    case (pick % 13)
      0: return '0;
      1: return 32'sd1;
      2: return -32'sd1;
      3: return 32'h80000000;
      4: return 32'h7FFFFFFF;
      5: return 32'sd1 <<< $urandom_range(0, 30);
      6: return -(32'sd1 <<< $urandom_range(0, 31));
      7: return (32'sd1 <<< $urandom_range(0, 30)) - 1;
      8: return 32'($signed($urandom_range(0, 65535)) - 32768);
      9: return 32'sd16384;
      10: return -32'sd16384;
      11: return -((32'sd1 <<< $urandom_range(1, 31)) - 1);
      default: return $urandom();
    endcase
  endfunction

  always @(posedge clk) begin
    cycle++;

    if (rst_n && out_valid) begin
      check_count++;
      if (sent.size() == 0) begin
        error_count++;
        $error("recip: result without an operand");
      end else begin
        operand_t operand;
        logic [38:0] expected;
        operand  = sent.pop_front();
        expected = reference(operand.re, operand.im);
        if (cycle - operand.cycle != Latency) begin
          error_count++;
          $error("recip: latency %0d", cycle - operand.cycle);
        end
        if (out_tag !== operand.tag
            || {out_r_valid, out_r_exp, out_r_re, out_r_im} !== expected) begin
          error_count++;
          $error("recip: D = (%0d, %0d) gave valid %b exp %0d R (%0d, %0d), expected %h",
                 operand.re, operand.im, out_r_valid, out_r_exp, out_r_re, out_r_im, expected);
        end
      end
    end

    in_valid <= 1'b0;
    if (rst_n && issued < OPERANDS && $urandom_range(0, 9) < 8) begin
      operand_t operand;
      case ($urandom_range(
          0, 3
      ))
        0: begin
          operand.re = edge_value($urandom());
          operand.im = edge_value($urandom());
        end
        1: begin
          operand.re = edge_value($urandom());
          operand.im = '0;
        end
        2: begin
          operand.re = '0;
          operand.im = edge_value($urandom());
        end
        3: begin
          // Equal parts reach the largest q, 2^31 at -65,535
          operand.re = edge_value($urandom());
          operand.im = operand.re;
        end
        default: begin
          operand.re = $urandom();
          operand.im = $urandom() >>> $urandom_range(0, 31);
        end
      endcase
      operand.tag   = TagWidth'(issued);
      operand.cycle = cycle + 1;
      sent.push_back(operand);
      in_valid <= 1'b1;
      in_re    <= operand.re;
      in_im    <= operand.im;
      in_tag   <= operand.tag;
      issued++;
    end
  end

  initial begin
    done        = 1'b0;
    error_count = 0;
    check_count = 0;
    cycle       = 0;
    issued      = 0;
    rst_n       = 1'b0;
    in_valid    = 1'b0;
    in_re       = '0;
    in_im       = '0;
    in_tag      = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (issued < OPERANDS || sent.size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    done = 1'b1;
  end

endmodule
