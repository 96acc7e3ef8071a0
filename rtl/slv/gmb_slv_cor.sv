// Solver correlation reader and conversion to binary32

module gmb_slv_cor
  import gmb_slv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         seq_cor_start,
    input logic         seq_cor_kill,
    input gmb_slv_job_t seq_cor_job,

    output logic                       slv_cor_rd_valid,
    output logic [   SlvLineWidth-1:0] slv_cor_rd_line,
    output logic [SlvCorAddrWidth-1:0] slv_cor_rd_addr,
    input  logic [SlvCorDataWidth-1:0] cor_slv_rd_data,

    output logic            cor_data_valid,
    output slv_cor_target_e cor_data_target,
    output slv_index_t      cor_data_index,
    output fp_t             cor_data_value,
    output logic            cor_seq_done
);

  localparam int unsigned ReturnLatency = 2;
  localparam int unsigned ConvertLatency = 3;
  localparam int unsigned InputStage = ReturnLatency + 1;
  localparam int unsigned Stages = InputStage + ConvertLatency + 1;

  typedef struct packed {
    logic            valid;
    logic            last;
    slv_cor_target_e target;
    slv_index_t      index;
  } request_t;

  logic                                  active_q;
  slv_cor_target_e                       target_q;
  slv_index_t                            index_q;
  slv_index_t                            count;
  logic                                  phase_end;
  logic                                  final_request;
  request_t                              request;
  request_t        [         Stages-1:0] request_q;
  logic            [    SlvExpWidth-1:0] scale;
  logic            [SlvCorDataWidth-1:0] word_q;

  always_comb begin
    case (target_q)
      COR_RYY: count = slv_index_t'(seq_cor_job.taps);
      COR_RXX: count = slv_index_t'(seq_cor_job.window);
      default:
      count = slv_index_t'(seq_cor_job.taps) + slv_index_t'(seq_cor_job.window)
          + slv_index_t'(seq_cor_job.delays) - slv_index_t'(2);
    endcase
  end

  assign phase_end = (index_q == count - slv_index_t'(1));
  assign final_request = phase_end && (target_q == COR_CROSS);

  // Requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      target_q <= COR_RYY;
      index_q  <= '0;
    end else if (seq_cor_kill) begin
      active_q <= 1'b0;
    end else if (seq_cor_start) begin
      active_q <= 1'b1;
      target_q <= COR_RYY;
      index_q  <= '0;
    end else if (active_q) begin
      if (!phase_end) begin
        index_q <= index_q + slv_index_t'(1);
      end else if (target_q == COR_CROSS) begin
        active_q <= 1'b0;
      end else begin
        target_q <= (target_q == COR_RYY) ? COR_RXX : COR_CROSS;
        index_q  <= '0;
      end
    end
  end

  always_comb begin
    request.valid  = active_q && !seq_cor_kill;
    request.last   = final_request;
    request.target = target_q;
    request.index  = index_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_cor_rd_valid <= 1'b0;
      slv_cor_rd_line  <= '0;
      slv_cor_rd_addr  <= '0;
    end else begin
      slv_cor_rd_valid <= request.valid;
      slv_cor_rd_line  <= seq_cor_job.line;
      case (target_q)
        COR_RYY: slv_cor_rd_addr <= SlvCorAddrWidth'(SlvCorRyyBase) + SlvCorAddrWidth'(index_q);
        COR_RXX: slv_cor_rd_addr <= SlvCorAddrWidth'(SlvCorRxxBase) + SlvCorAddrWidth'(index_q);
        default: slv_cor_rd_addr <= SlvCorAddrWidth'(SlvCorCrossBase) + SlvCorAddrWidth'(index_q);
      endcase
    end
  end

  // Returned words and their conversion
  // Stage 0 is the cycle of the request on the port, so the word arrives at stage 2.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else if (seq_cor_kill) begin
      request_q <= '0;
    end else begin
      request_q <= {request_q[Stages-2:0], request};
    end
  end

  // The word is registered before the conversion, whose first stage negates it
  always_ff @(posedge clk) begin
    if (request_q[ReturnLatency].valid) begin
      word_q <= cor_slv_rd_data;
    end
  end

  assign scale = (request_q[InputStage].target == COR_RXX) ? seq_cor_job.rxx_exp
      : seq_cor_job.cor_exp;

  gmb_fp_from_int48 u_convert (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (request_q[InputStage].valid),
      .in_word   (word_q),
      .in_scale  (scale),
      .out_valid (cor_data_valid),
      .out_result(cor_data_value)
  );

  logic unused_job_fields;
  assign unused_job_fields = ^{
    seq_cor_job.gen,
    seq_cor_job.delay0,
    seq_cor_job.load_exp,
    seq_cor_job.shift_exp,
    seq_cor_job.pivot_exp,
    seq_cor_job.iterations
  };

  assign cor_data_target = request_q[Stages-1].target;
  assign cor_data_index = request_q[Stages-1].index;
  assign cor_seq_done = request_q[Stages-1].valid && request_q[Stages-1].last;

endmodule
