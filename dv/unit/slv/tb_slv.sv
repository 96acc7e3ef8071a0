// Unit testbench of the eigen-solver against the C model

module tb_slv;
  import gmb_slv_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned NumLines = 4;

  // Solver specification: limits, port widths and correlation words
  localparam int TapsMin = 8;
  localparam int TapsMax = 32;
  localparam int WindowMax = 128;
  localparam int DelaysMax = 32;
  localparam int QueueDepth = 4;
  localparam int ShiftAttempts = 4;
  localparam int unsigned LineWidth = 2;
  localparam int unsigned GenWidth = 4;
  localparam int unsigned TapsWidth = 6;
  localparam int unsigned WindowWidth = 8;
  localparam int unsigned DelaysWidth = 6;
  localparam int unsigned DelayWidth = 10;
  localparam int unsigned DelayIndexWidth = 5;
  localparam int unsigned ExpWidth = 6;
  localparam int unsigned TapScaleWidth = 9;
  localparam int unsigned TapIndexWidth = 5;
  localparam int unsigned TapValueWidth = 18;
  localparam int unsigned CorAddrWidth = 9;
  localparam int unsigned CorDataWidth = 48;
  localparam int RyyBase = 0;
  localparam int RxxBase = 32;
  localparam int CrossBase = 160;
  localparam int CorWords = CrossBase + 190;
  localparam int unsigned ResultFields = 8;
  localparam int AbortCyclesMax = 64;
  localparam longint BudgetCyclesPerDelay = 2_000_000;
  localparam int MinChecks = 1000;
  localparam longint HangFactor = 4;
  localparam longint HangSlack = 20_000;
  localparam int ScanStepsMax = 256;
  localparam longint CycleLimit = 20_000_000;
  localparam longint WaitCyclesMax = 4_000_000;
  localparam longint SpecDrainCycles = 27;

  // Loop kinds of the model
  localparam int LoopTail = 0;
  localparam int LoopShort = 1;
  localparam int LoopSilent = 2;
  localparam int LoopDc = 3;

  // Correlations as the correlator would leave them
  localparam int LoopLog2n = 9;
  localparam int LoopAvgExp = 2;
  localparam int LoopSnrDb = 50;

  // Loops of the accuracy run, with its correlator settings
  localparam string AccuracyCases = "../../../dv/tests/cases/slv_accuracy_loops.txt";
  localparam int AccuracyLog2n = 10;
  localparam int AccuracyAvgExp = 4;
  localparam int AccuracyUnitCases = 2;
  localparam fp_t ResidualBound = 32'h3C80_0000;
  localparam real NormUlp = 2.0 ** -23;
  localparam longint AccuracyCycleLimit = 4_000_000_000;

  // Typical job exponents
  localparam int LoadExp = 12;
  localparam int ShiftExp = 16;
  localparam int PivotExp = 20;
  localparam int Iterations = 24;

  // Result array of the model
  localparam int ResStatus = 0;
  localparam int ResDelay = 1;
  localparam int ResDelayIndex = 2;
  localparam int ResMse = 3;
  localparam int ResFailed = 4;
  localparam int ResResidual = 5;
  localparam int ResTapScale = 6;
  localparam int ResRetried = 7;

  import "DPI-C" function int gmb_slv_dpi_solve(
    input  int     taps,
    input  int     window,
    input  int     delays,
    input  int     delay0,
    input  int     cor_exp,
    input  int     rxx_exp,
    input  int     load_exp,
    input  int     shift_exp,
    input  int     pivot_exp,
    input  int     iterations,
    input  longint words     [    CorWords],
    output int     result    [ResultFields],
    output int     tap_values[     TapsMax]
  );
  import "DPI-C" function int gmb_slv_dpi_loop_real(
    input  int     seed,
    input  int     kind,
    input  int     taps,
    input  int     window,
    input  int     delays,
    input  int     log2n,
    input  int     avg_exp,
    input  int     product_shift,
    input  real    snr_db,
    output int     delay0,
    output longint words        [CorWords]
  );
  import "DPI-C" function int gmb_slv_dpi_loop(
    input  int     seed,
    input  int     kind,
    input  int     taps,
    input  int     window,
    input  int     delays,
    input  int     log2n,
    input  int     avg_exp,
    input  int     product_shift,
    input  int     snr_db,
    output int     delay0,
    output longint words        [CorWords]
  );

  typedef logic [TapsMax-1:0][TapValueWidth-1:0] tap_set_t;

  typedef struct {
    gmb_slv_job_t    job;
    gmb_slv_result_t result;
    tap_set_t        taps;
    longint          accept_cycle;
    longint          head_cycle;
    longint          abort_cycle;
    bit              queued_abort;
    int              reads;
    int              read_total;
    int              taps_written;
    longint          last_tap_cycle;
    longint          cycle_bound;
    int              retried;
  } job_entry_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Four-line solver
  logic ctl_slv_job_valid;
  logic slv_ctl_job_ready;
  gmb_slv_job_t ctl_slv_job;
  logic slv_ctl_job_refused;
  logic [NumLines-1:0] ctl_slv_abort;
  logic slv_cor_rd_valid;
  logic [LineWidth-1:0] slv_cor_rd_line;
  logic [CorAddrWidth-1:0] slv_cor_rd_addr;
  logic [CorDataWidth-1:0] cor_slv_rd_data;
  logic slv_teq_tap_valid;
  logic [LineWidth-1:0] slv_teq_tap_line;
  logic [TapIndexWidth-1:0] slv_teq_tap_index;
  logic [TapValueWidth-1:0] slv_teq_tap_value;
  logic slv_teq_commit;
  logic [LineWidth-1:0] slv_teq_commit_line;
  logic [GenWidth-1:0] slv_teq_commit_gen;
  logic slv_ctl_done;
  gmb_slv_result_t slv_ctl_result;

  gmb_slv #(
      .NUM_LINES(NumLines)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_slv_job_valid  (ctl_slv_job_valid),
      .slv_ctl_job_ready  (slv_ctl_job_ready),
      .ctl_slv_job        (ctl_slv_job),
      .slv_ctl_job_refused(slv_ctl_job_refused),
      .ctl_slv_abort      (ctl_slv_abort),
      .slv_cor_rd_valid   (slv_cor_rd_valid),
      .slv_cor_rd_line    (slv_cor_rd_line),
      .slv_cor_rd_addr    (slv_cor_rd_addr),
      .cor_slv_rd_data    (cor_slv_rd_data),
      .slv_teq_tap_valid  (slv_teq_tap_valid),
      .slv_teq_tap_line   (slv_teq_tap_line),
      .slv_teq_tap_index  (slv_teq_tap_index),
      .slv_teq_tap_value  (slv_teq_tap_value),
      .slv_teq_commit     (slv_teq_commit),
      .slv_teq_commit_line(slv_teq_commit_line),
      .slv_teq_commit_gen (slv_teq_commit_gen),
      .slv_ctl_done       (slv_ctl_done),
      .slv_ctl_result     (slv_ctl_result)
  );

  // One-line solver, which must refuse every line but 0
  logic single_job_valid;
  logic single_job_ready;
  gmb_slv_job_t single_job;
  logic single_job_refused;
  logic [NumLines-1:0] single_abort;
  logic single_rd_valid;
  logic [LineWidth-1:0] single_rd_line;
  logic [CorAddrWidth-1:0] single_rd_addr;
  logic single_tap_valid;
  logic [LineWidth-1:0] single_tap_line;
  logic [TapIndexWidth-1:0] single_tap_index;
  logic [TapValueWidth-1:0] single_tap_value;
  logic single_commit;
  logic [LineWidth-1:0] single_commit_line;
  logic [GenWidth-1:0] single_commit_gen;
  logic single_done;
  gmb_slv_result_t single_result;

  gmb_slv #(
      .NUM_LINES(1)
  ) u_dut_single (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_slv_job_valid  (single_job_valid),
      .slv_ctl_job_ready  (single_job_ready),
      .ctl_slv_job        (single_job),
      .slv_ctl_job_refused(single_job_refused),
      .ctl_slv_abort      (single_abort),
      .slv_cor_rd_valid   (single_rd_valid),
      .slv_cor_rd_line    (single_rd_line),
      .slv_cor_rd_addr    (single_rd_addr),
      .cor_slv_rd_data    (cor_slv_rd_data),
      .slv_teq_tap_valid  (single_tap_valid),
      .slv_teq_tap_line   (single_tap_line),
      .slv_teq_tap_index  (single_tap_index),
      .slv_teq_tap_value  (single_tap_value),
      .slv_teq_commit     (single_commit),
      .slv_teq_commit_line(single_commit_line),
      .slv_teq_commit_gen (single_commit_gen),
      .slv_ctl_done       (single_done),
      .slv_ctl_result     (single_result)
  );

  // Correlation memory, read data two cycles after the request
  longint cor_mem[NumLines][CorWords];
  logic [1:0] rd_valid_pipe;
  logic [1:0][LineWidth-1:0] rd_line_pipe;
  logic [1:0][CorAddrWidth-1:0] rd_addr_pipe;
  logic [CorDataWidth-1:0] rd_noise;

  always @(posedge clk) begin
    rd_valid_pipe <= {rd_valid_pipe[0], rst_n && slv_cor_rd_valid};
    rd_line_pipe <= {rd_line_pipe[0], slv_cor_rd_line};
    rd_addr_pipe <= {rd_addr_pipe[0], slv_cor_rd_addr};
    rd_noise <= CorDataWidth'({$urandom, $urandom});
  end

  // Between answers the data is noise, so that nothing can rely on a held word
  always_comb begin
    if (rd_valid_pipe[1] && int'(rd_addr_pipe[1]) < CorWords) begin
      cor_slv_rd_data = cor_mem[rd_line_pipe[1]][rd_addr_pipe[1]][CorDataWidth-1:0];
    end else begin
      cor_slv_rd_data = rd_noise;
    end
  end

  // Scoreboard state
  logic rst_n_last;
  job_entry_t pending[$];
  bit line_busy[NumLines];
  longint cycle;
  int check_count;
  int error_count;
  int done_count;
  int refused_count;
  int single_refused_count;
  longint last_duration;
  job_entry_t last_done;
  longint wait_deadline;
  string wait_name;
  int line_done_count[NumLines];
  int line_read_count[NumLines];
  int offer_count;
  bit last_offer_refused;
  int single_offer_count;
  longint reset_end_cycle;
  longint cycle_limit;

  // Errors are printed as they come and raised once at the end, so that one
  // run lists all of them in both simulators
  task automatic fail(input string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    error_count++;
  endtask

  task automatic check(input bit condition, input string message);
    check_count++;
    if (!condition) fail(message);
  endtask

  // Per-cycle protocol checks, not counted
  task automatic hold(input bit condition, input string message);
    if (!condition) fail(message);
  endtask

  task automatic finish_test();
    $display("%0d jobs done, %0d refused, %0d checks", done_count, refused_count, check_count);
    if (check_count < MinChecks) fail($sformatf("only %0d checks made", check_count));
    if (error_count == 0) begin
      $display("GMB-RESULT PASS slv checks=%0d", check_count);
    end else begin
      $display("GMB-RESULT FAIL slv errors=%0d checks=%0d", error_count, check_count);
      $error("%0d errors", error_count);
    end
    $finish;
  endtask

  function automatic int word_address(input gmb_slv_job_t job, input int index);
    if (index < int'(job.taps)) return RyyBase + index;
    index -= int'(job.taps);
    if (index < int'(job.window)) return RxxBase + index;
    return CrossBase + index - int'(job.window);
  endfunction

  function automatic int read_total(input gmb_slv_job_t job);
    return 2 * int'(job.taps) + 2 * int'(job.window) + int'(job.delays) - 2;
  endfunction

  function automatic bit job_in_range(input gmb_slv_job_t job);
    int taps = int'(job.taps);
    int window = int'(job.window);
    int delays = int'(job.delays);
    return taps >= TapsMin && taps <= TapsMax && window >= 1 && window <= WindowMax &&
        delays >= 1 && delays <= DelaysMax && job.iterations != '0;
  endfunction

  function automatic longint ceil4(input longint n);
    return (n + 3) / 4;
  endfunction

  // Cycle count of one job from the solver specification's table, with every
  // shifted factorization retried three times
  function automatic longint cycle_estimate(input gmb_slv_job_t job);
    longint taps = longint'(job.taps);
    longint window = longint'(job.window);
    longint z_cycles = 0;
    longint r_cycles = 0;
    longint chol_cycles = 0;
    longint iteration_cycles = 250;
    for (longint i = 0; i < taps; i++) begin
      z_cycles += window * (i / 4 + 1) + window + SpecDrainCycles;
    end
    for (longint i = 0; i < window; i++) begin
      r_cycles += 4 * ceil4(i + 1) * ceil4(taps) + SpecDrainCycles;
      chol_cycles += 4 * (i / 4 + 1) + 72 + 4 * (i / 4 + 1) * ceil4(
          window - i - 1
      ) + window - i - 1 + SpecDrainCycles;
      iteration_cycles += 23 + 4 * ceil4(i) + 15 + ceil4(i);
    end
    return 40_000 + longint'(job.delays) * (z_cycles + ShiftAttempts * (r_cycles + chol_cycles) +
        longint'(job.iterations) * iteration_cycles + 4_000);
  endfunction

  function automatic gmb_slv_job_t make_job(input int line, input int gen, input int taps,
                                            input int window, input int delays, input int delay0);
    gmb_slv_job_t job;
    job.line = LineWidth'(line);
    job.gen = GenWidth'(gen);
    job.taps = TapsWidth'(taps);
    job.window = WindowWidth'(window);
    job.delays = DelaysWidth'(delays);
    job.delay0 = DelayWidth'(delay0);
    job.cor_exp = ExpWidth'(LoopAvgExp);
    job.rxx_exp = '0;
    job.load_exp = ExpWidth'(LoadExp);
    job.shift_exp = ExpWidth'(ShiftExp);
    job.pivot_exp = ExpWidth'(PivotExp);
    job.iterations = ExpWidth'(Iterations);
    return job;
  endfunction

  // Model result of a job on the words of its line
  function automatic void model_solve(input gmb_slv_job_t job, input longint words[CorWords],
                                      output gmb_slv_result_t result, output tap_set_t taps,
                                      output int retried);
    int fields[ResultFields];
    int values[TapsMax];
    void'(gmb_slv_dpi_solve(
        int'(job.taps),
        int'(job.window),
        int'(job.delays),
        int'(job.delay0),
        int'(job.cor_exp),
        int'(job.rxx_exp),
        int'(job.load_exp),
        int'(job.shift_exp),
        int'(job.pivot_exp),
        int'(job.iterations),
        words,
        fields,
        values
    ));
    result = '0;
    result.line = job.line;
    result.gen = job.gen;
    result.status = slv_status_e'(fields[ResStatus][1:0]);
    result.delay = DelayWidth'(fields[ResDelay]);
    result.delay_index = DelayIndexWidth'(fields[ResDelayIndex]);
    result.mse = fp_t'(fields[ResMse]);
    result.failed = DelaysMax'(fields[ResFailed]);
    result.residual = fp_t'(fields[ResResidual]);
    result.tap_scale = TapScaleWidth'(fields[ResTapScale]);
    for (int i = 0; i < TapsMax; i++) taps[i] = TapValueWidth'(values[i]);
    retried = fields[ResRetried];
  endfunction

  function automatic string describe(input gmb_slv_job_t job);
    return $sformatf(
        "line %0d gen %0d L=%0d Nb=%0d D=%0d delay0=%0d Ey=%0d Ex=%0d El=%0d Es=%0d T=%0d I=%0d",
        job.line,
        job.gen,
        job.taps,
        job.window,
        job.delays,
        job.delay0,
        job.cor_exp,
        job.rxx_exp,
        job.load_exp,
        job.shift_exp,
        job.pivot_exp,
        job.iterations
    );
  endfunction

  function automatic string show_result(input gmb_slv_result_t result);
    logic signed [TapScaleWidth-1:0] scale;
    scale = result.tap_scale;
    return $sformatf(
        "status %s delay %0d index %0d mse %h failed %h residual %h scale %0d",
        result.status.name(),
        result.delay,
        result.delay_index,
        result.mse,
        result.failed,
        result.residual,
        scale
    );
  endfunction

  function automatic int find_pending(input int line);
    for (int i = 0; i < pending.size(); i++) begin
      if (int'(pending[i].job.line) == line) return i;
    end
    return -1;
  endfunction

  // Monitor of the four-line solver
  always @(posedge clk) begin
    job_entry_t head;
    logic signed [TapValueWidth-1:0] seen_tap;
    logic signed [TapValueWidth-1:0] model_tap;
    cycle++;
    rst_n_last <= rst_n;
    if (cycle > cycle_limit || cycle > wait_deadline) begin
      fail(cycle > cycle_limit ? "cycle limit reached" : {"no end to the wait for ", wait_name});
      finish_test();
    end

    if (!rst_n) begin
      // The first edge in reset may still see the power-up state
      if (!rst_n_last)
        hold(
            !slv_ctl_job_ready && !slv_ctl_job_refused && !slv_cor_rd_valid &&
                !slv_teq_tap_valid && !slv_teq_commit && !slv_ctl_done,
            "an output is high in reset");
      pending.delete();
      foreach (line_busy[line]) line_busy[line] = 1'b0;
      foreach (line_read_count[line]) line_read_count[line] = 0;
    end else begin
      // Correlation reads come only from the job at the head, in address order
      if (slv_cor_rd_valid) begin
        if (pending.size() == 0 || pending[0].job.line != slv_cor_rd_line) begin
          fail($sformatf("read of line %0d with no running job of it", slv_cor_rd_line));
        end else if (pending[0].queued_abort) begin
          fail($sformatf("read of line %0d for a job aborted in the queue", slv_cor_rd_line));
        end else begin
          head = pending[0];
          check(head.reads < head.read_total && int'(slv_cor_rd_addr) == word_address(
                head.job, head.reads), $sformatf(
                "read %0d of %s at word %0d, expected %0d",
                head.reads,
                describe(
                    head.job
                ),
                slv_cor_rd_addr,
                word_address(
                    head.job, head.reads
                )
                ));
          head.reads++;
          pending[0] = head;
          line_read_count[slv_cor_rd_line]++;
        end
      end

      // Staging writes, index order, one per cycle, never after an abort
      if (slv_teq_tap_valid) begin
        if (pending.size() == 0 || pending[0].job.line != slv_teq_tap_line) begin
          fail($sformatf("tap write of line %0d with no running job of it", slv_teq_tap_line));
        end else begin
          head = pending[0];
          check(head.abort_cycle < 0 || head.abort_cycle == cycle, $sformatf(
                "tap write %0d of line %0d after its abort", slv_teq_tap_index, slv_teq_tap_line));
          check(
              head.result.status == SLV_OK, $sformatf(
              "tap write for a job that ends %s: %s", head.result.status.name(), describe(head.job)
              ));
          check(
              int'(slv_teq_tap_index) == head.taps_written &&
                    (head.taps_written == 0 || head.last_tap_cycle == cycle - 1),
              $sformatf(
              "tap write index %0d, expected %0d in consecutive cycles",
              slv_teq_tap_index,
              head.taps_written
              ));
          seen_tap  = slv_teq_tap_value;
          model_tap = head.taps[slv_teq_tap_index];
          check(seen_tap == model_tap, $sformatf(
                "tap %0d is %0d, model %0d: %s",
                slv_teq_tap_index,
                seen_tap,
                model_tap,
                describe(
                    head.job
                )
                ));
          head.taps_written++;
          head.last_tap_cycle = cycle;
          pending[0] = head;
        end
      end

      // Commit, on the cycle after the last write and with the done pulse
      if (slv_teq_commit) begin
        if (pending.size() == 0) begin
          fail("commit with no job");
        end else begin
          head = pending[0];
          check(slv_teq_commit_line == head.job.line && slv_teq_commit_gen == head.job.gen,
                $sformatf(
                "commit of line %0d gen %0d, job is line %0d gen %0d",
                slv_teq_commit_line,
                slv_teq_commit_gen,
                head.job.line,
                head.job.gen
                ));
          check(head.taps_written == TapsMax && head.last_tap_cycle == cycle - 1, $sformatf(
                "commit after %0d tap writes, last one %0d cycles ago",
                head.taps_written,
                cycle - head.last_tap_cycle
                ));
          check(head.abort_cycle < 0, "commit after an abort");
          check(slv_ctl_done && slv_ctl_result.status == SLV_OK,
                "commit without a done pulse with SLV_OK");
        end
      end

      // Results in arrival order
      if (slv_ctl_done) begin
        if (pending.size() == 0) begin
          fail($sformatf("done with no job: %s", show_result(slv_ctl_result)));
        end else begin
          gmb_slv_result_t expected;
          head = pending.pop_front();
          expected = head.result;
          if (head.abort_cycle < 0) check_retries(head);
          if (head.abort_cycle >= 0) begin
            expected = '0;
            expected.line = head.job.line;
            expected.gen = head.job.gen;
            expected.status = SLV_ABORTED;
            if (!head.queued_abort) begin
              check(cycle - head.abort_cycle <= longint'(AbortCyclesMax), $sformatf(
                    "running job ended %0d cycles after its abort", cycle - head.abort_cycle));
            end else begin
              check(head.reads == 0, "job aborted in the queue read correlations");
            end
          end else begin
            check(head.reads == head.read_total, $sformatf(
                  "%0d of %0d correlation words read: %s",
                  head.reads,
                  head.read_total,
                  describe(
                      head.job
                  )
                  ));
            if (expected.status == SLV_OK) begin
              check(slv_teq_commit, "done with SLV_OK and no commit");
            end else begin
              check(head.taps_written == 0 && !slv_teq_commit,
                    "taps written or committed for a job that did not end OK");
            end
          end
          check(slv_ctl_result == expected, $sformatf(
                "%s\n  result %s\n  model  %s",
                describe(
                    head.job
                ),
                show_result(
                    slv_ctl_result
                ),
                show_result(
                    expected
                )
                ));
          line_busy[head.job.line] = 1'b0;
          line_done_count[head.job.line]++;
          done_count++;
          last_duration = cycle - head.accept_cycle;
          last_done = head;
          if (pending.size() != 0) pending[0].head_cycle = cycle;
        end
      end

      // Aborts: the head runs, every other job waits in the queue
      for (int line = 0; line < NumLines; line++) begin
        if (ctl_slv_abort[line] && line_busy[line]) begin
          int index;
          index = find_pending(line);
          if (index >= 0 && pending[index].abort_cycle < 0) begin
            pending[index].abort_cycle  = cycle;
            pending[index].queued_abort = index != 0;
          end
        end
      end

      // Job offers
      hold(slv_ctl_job_ready || pending.size() >= QueueDepth,
           "job not ready with a free queue entry");
      if (ctl_slv_job_valid && slv_ctl_job_ready) begin
        bit refuse;
        refuse = line_busy[ctl_slv_job.line] || !job_in_range(ctl_slv_job);
        check(slv_ctl_job_refused == refuse, $sformatf(
              "job %s %s", describe(ctl_slv_job), refuse ? "was not refused" : "was refused"));
        if (slv_ctl_job_refused) refused_count++;
        offer_count++;
        last_offer_refused = slv_ctl_job_refused;
        if (!refuse) begin
          job_entry_t entry;
          longint words[CorWords];
          int retried;
          words = cor_mem[ctl_slv_job.line];
          entry.job = ctl_slv_job;
          model_solve(ctl_slv_job, words, entry.result, entry.taps, retried);
          entry.result.line = ctl_slv_job.line;
          entry.result.gen = ctl_slv_job.gen;
          entry.accept_cycle = cycle;
          entry.head_cycle = cycle;
          entry.abort_cycle = -1;
          entry.queued_abort = 1'b0;
          entry.reads = 0;
          entry.read_total = read_total(ctl_slv_job);
          entry.taps_written = 0;
          entry.last_tap_cycle = 0;
          entry.cycle_bound = HangFactor * cycle_estimate(ctl_slv_job) + HangSlack;
          entry.retried = retried;
          pending.push_back(entry);
          line_busy[ctl_slv_job.line] = 1'b1;
        end
      end else begin
        hold(!slv_ctl_job_refused, "refused pulse without an offer taken");
      end

      // Every loop is bounded, so a missing result is a hang
      if (pending.size() != 0 && cycle - pending[0].head_cycle > pending[0].cycle_bound) begin
        fail($sformatf(
             "no result after %0d cycles: %s",
             cycle - pending[0].head_cycle,
             describe(
                 pending[0].job
             )
             ));
        finish_test();
      end
    end
  end

  // Shifted factorizations that trip the conditioning test, as the four-line
  // sequencer takes them, per delay of the running job
  logic [DelaysMax-1:0] rtl_tripped;
  int rtl_trips[DelaysMax];
  int exhausted_delays;
  int retried_delays;

  always @(posedge clk) begin
    if (!rst_n || (u_dut.u_seq.state_q == SEQ_IDLE)) begin
      rtl_tripped = '0;
      foreach (rtl_trips[delay]) rtl_trips[delay] = 0;
    end else if (u_dut.u_seq.state_q == SEQ_CHOL_DECIDE && u_dut.u_seq.chol_q == CHOL_RDELTA
                 && !u_dut.scalar_seq_pivot_ok && !u_dut.seq_kill) begin
      rtl_tripped[u_dut.u_seq.delay_q] = 1'b1;
      rtl_trips[u_dut.u_seq.delay_q]++;
    end
  end

  // Compared at a job's done: the delays that retried and passed match the
  // model, no delay trips more than once per shift, and a delay that trips
  // at every shift is marked failed
  task automatic check_retries(input job_entry_t head);
    logic [DelaysMax-1:0] passed_after_retry;
    passed_after_retry = rtl_tripped & ~slv_ctl_result.failed;
    check(passed_after_retry == DelaysMax'(head.retried), $sformatf(
          "delays retried and passed %h, model %h: %s",
          passed_after_retry,
          head.retried,
          describe(
              head.job
          )
          ));
    for (int delay = 0; delay < DelaysMax; delay++) begin
      check(rtl_trips[delay] <= ShiftAttempts, $sformatf(
            "delay %0d tripped %0d times", delay, rtl_trips[delay]));
      if (rtl_trips[delay] == ShiftAttempts) begin
        check(slv_ctl_result.failed[delay] || slv_ctl_result.status == SLV_COND, $sformatf(
              "delay %0d tripped at every shift and was not marked failed", delay));
        exhausted_delays++;
      end
    end
    retried_delays += $countones(passed_after_retry);
  endtask

  // Monitor of the one-line solver
  always @(posedge clk) begin
    if (rst_n) begin
      if (single_job_valid && single_job_ready) begin
        check(single_job_refused, $sformatf("one-line build took %s", describe(single_job)));
        single_refused_count++;
        single_offer_count++;
      end else begin
        hold(!single_job_refused, "one-line build refused with no offer taken");
      end
      if (single_rd_valid || single_tap_valid || single_commit || single_done) begin
        fail("one-line build ran a job it should have refused");
      end
    end
  end

  // Stimulus helpers. The stimulus drives and looks at the monitor's counts
  // only on falling edges, half a cycle away from everything the rising edge
  // does, so no ordering between processes matters.

  task automatic idle_inputs();
    ctl_slv_job_valid = 1'b0;
    ctl_slv_job = '0;
    ctl_slv_abort = '0;
    single_job_valid = 1'b0;
    single_job = '0;
    single_abort = '0;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    reset_end_cycle = cycle;
  endtask

  task automatic load_loop(input int line, input int seed, input int kind, input int taps,
                           input int window, input int delays, output int delay0);
    longint words[CorWords];
    int saturated;
    saturated = gmb_slv_dpi_loop(seed, kind, taps, window, delays, LoopLog2n, LoopAvgExp, 0,
                                 LoopSnrDb, delay0, words);
    check(saturated == 0, $sformatf("loop %0d saturated %0d accumulators", seed, saturated));
    cor_mem[line] = words;
  endtask

  // Every wait of the stimulus is bounded
  task automatic arm_wait(input string name);
    wait_name = name;
    wait_deadline = cycle + WaitCyclesMax;
  endtask

  task automatic disarm_wait();
    wait_deadline = cycle_limit;
  endtask

  // Offers a job until it is taken, returns whether it was refused
  task automatic offer(input gmb_slv_job_t job, output bit refused);
    int count_before = offer_count;
    ctl_slv_job = job;
    ctl_slv_job_valid = 1'b1;
    arm_wait("job ready");
    do @(negedge clk); while (offer_count == count_before);
    disarm_wait();
    refused = last_offer_refused;
    ctl_slv_job_valid = 1'b0;
  endtask

  task automatic submit(input gmb_slv_job_t job);
    bit refused;
    offer(job, refused);
  endtask

  task automatic wait_idle();
    while (pending.size() != 0) @(negedge clk);
  endtask

  task automatic wait_done(input int line, input int count_before);
    arm_wait($sformatf("the result of line %0d", line));
    while (line_done_count[line] == count_before) @(negedge clk);
    disarm_wait();
  endtask

  task automatic run_job(input gmb_slv_job_t job);
    submit(job);
    wait_idle();
  endtask

  task automatic abort_line(input int line);
    ctl_slv_abort = NumLines'(1) << line;
    @(negedge clk);
    ctl_slv_abort = '0;
  endtask

  task automatic wait_first_read(input int line);
    arm_wait($sformatf("a read of line %0d", line));
    while (line_read_count[line] == 0) @(negedge clk);
    disarm_wait();
  endtask

  function automatic gmb_slv_result_t expected_result(input gmb_slv_job_t job);
    gmb_slv_result_t result;
    tap_set_t taps;
    int retried;
    model_solve(job, cor_mem[job.line], result, taps, retried);
    return result;
  endfunction

  // Lowers rxx(0) step by step until the model ends the job as asked
  typedef enum int {
    WANT_RETRY,
    WANT_SOME_FAILED,
    WANT_ALL_FAILED
  } want_e;

  task automatic lower_rxx0(input gmb_slv_job_t job, input int step_shift, input want_e want,
                            output bit found);
    longint original = cor_mem[job.line][RxxBase];
    longint step = original >>> step_shift;
    gmb_slv_result_t result;
    tap_set_t taps;
    int retried;
    found = 1'b0;
    for (int count = 1; count <= ScanStepsMax && !found; count++) begin
      cor_mem[job.line][RxxBase] = original - count * step;
      model_solve(job, cor_mem[job.line], result, taps, retried);
      case (want)
        WANT_RETRY: found = result.status == SLV_OK && retried != 0;
        WANT_SOME_FAILED: found = result.status == SLV_OK && result.failed != '0;
        default: found = result.status == SLV_ALL_FAILED;
      endcase
    end
    if (!found) cor_mem[job.line][RxxBase] = original;
  endtask

  // Cases

  task automatic case_random_loops();
    int delay0;
    load_loop(0, 11, LoopTail, 8, 16, 4, delay0);
    run_job(make_job(0, 1, 8, 16, 4, delay0));
    load_loop(1, 12, LoopShort, 16, 32, 3, delay0);
    run_job(make_job(1, 2, 16, 32, 3, delay0));
    load_loop(2, 13, LoopTail, 32, 20, 2, delay0);
    run_job(make_job(2, 3, 32, 20, 2, delay0));
    load_loop(3, 14, LoopTail, 16, 48, 2, delay0);
    run_job(make_job(3, 4, 16, 48, 2, delay0));
    load_loop(0, 15, LoopShort, 8, 96, 1, delay0);
    begin
      gmb_slv_job_t job = make_job(0, 5, 8, 96, 1, delay0);
      job.iterations = 6;
      run_job(job);
    end
  endtask

  task automatic case_best_not_last();
    int delay0;
    bit found = 1'b0;
    for (int seed = 100; seed < 140 && !found; seed++) begin
      gmb_slv_job_t job;
      gmb_slv_result_t result;
      load_loop(1, seed, LoopTail, 8, 24, 6, delay0);
      job = make_job(1, 6, 8, 24, 6, delay0);
      result = expected_result(job);
      if (result.status == SLV_OK && result.delay_index > 0 && result.delay_index < 5) begin
        found = 1'b1;
        $display("best delay %0d of 6 candidates, loop %0d", result.delay_index, seed);
        run_job(job);
      end
    end
    check(found, "no loop with its best delay inside the candidates");
  endtask

  task automatic case_singular_lines();
    int delay0;
    gmb_slv_job_t job;
    load_loop(2, 21, LoopSilent, 8, 16, 2, delay0);
    job = make_job(2, 7, 8, 16, 2, delay0);
    check(expected_result(job).status == SLV_COND, "model does not flag the silent line");
    run_job(job);
    load_loop(3, 22, LoopDc, 16, 16, 2, delay0);
    job = make_job(3, 8, 16, 16, 2, delay0);
    check(expected_result(job).status == SLV_COND, "model does not flag the DC-only line");
    run_job(job);
  endtask

  task automatic case_retry_and_failed_delays();
    int delay0;
    bit found;
    gmb_slv_job_t job;
    load_loop(0, 31, LoopShort, 8, 16, 2, delay0);
    job = make_job(0, 9, 8, 16, 2, delay0);
    lower_rxx0(job, ShiftExp + 2, WANT_RETRY, found);
    check(found, "no rxx(0) makes the model retry the shifted factorization");
    run_job(job);

    load_loop(1, 32, LoopShort, 8, 16, 3, delay0);
    job = make_job(1, 10, 8, 16, 3, delay0);
    lower_rxx0(job, 8, WANT_ALL_FAILED, found);
    check(found, "no rxx(0) makes every delay fail in the model");
    run_job(job);

    // Some delays fail and the job still ends with taps
    found = 1'b0;
    for (int seed = 33; seed < 41 && !found; seed++) begin
      for (int step_shift = 8; step_shift <= 14 && !found; step_shift += 2) begin
        load_loop(2, seed, LoopShort, 8, 16, 4, delay0);
        job = make_job(2, 11, 8, 16, 4, delay0);
        lower_rxx0(job, step_shift, WANT_SOME_FAILED, found);
      end
    end
    check(found, "no rxx(0) makes some but not all delays fail in the model");
    run_job(job);
    check(last_done.result.status == SLV_OK && last_done.result.failed != '0,
          "the job with failed delays did not end with taps");

    $display("shift retries that passed %0d, delays failed after every shift %0d", retried_delays,
             exhausted_delays);
    check(retried_delays > 0, "no shifted factorization passed after a retry");
    check(exhausted_delays > 0, "no delay tripped the conditioning test at every shift");
  endtask

  task automatic case_refusals();
    int delay0;
    bit refused;
    gmb_slv_job_t job;
    gmb_slv_job_t bad;
    load_loop(0, 41, LoopTail, 8, 16, 1, delay0);
    job = make_job(0, 11, 8, 16, 1, delay0);
    bad = job;
    bad.taps = TapsWidth'(TapsMin - 1);
    offer(bad, refused);
    bad = job;
    bad.taps = TapsWidth'(TapsMax + 1);
    offer(bad, refused);
    bad = job;
    bad.window = 0;
    offer(bad, refused);
    bad = job;
    bad.window = WindowWidth'(WindowMax + 1);
    offer(bad, refused);
    bad = job;
    bad.delays = 0;
    offer(bad, refused);
    bad = job;
    bad.delays = DelaysWidth'(DelaysMax + 1);
    offer(bad, refused);
    bad = job;
    bad.iterations = 0;
    offer(bad, refused);
    begin
      int done_before;
      done_before = done_count;
      abort_line(3);
      repeat (AbortCyclesMax) @(negedge clk);
      check(done_count == done_before, "abort of an idle line gave a result");
    end

    // One-line build
    single_job = make_job(1, 0, 8, 16, 1, 0);
    single_job_valid = 1'b1;
    arm_wait("the one-line build to be ready");
    while (single_offer_count < 1) @(negedge clk);
    single_job = make_job(0, 0, 7, 16, 1, 0);
    while (single_offer_count < 2) @(negedge clk);
    disarm_wait();
    single_job_valid = 1'b0;
    single_abort = 4'b0110;
    @(negedge clk);
    single_abort = '0;
    repeat (AbortCyclesMax) @(negedge clk);
    check(single_refused_count == 2, "one-line build did not refuse both jobs");
    run_job(job);
  endtask

  task automatic case_queue_and_aborts();
    int delay0[NumLines];
    int done_before;
    bit refused;
    gmb_slv_job_t job[NumLines];
    load_loop(0, 51, LoopTail, 8, 16, 2, delay0[0]);
    load_loop(1, 52, LoopShort, 8, 20, 2, delay0[1]);
    load_loop(2, 53, LoopTail, 16, 16, 1, delay0[2]);
    load_loop(3, 54, LoopTail, 8, 24, 2, delay0[3]);
    for (int line = 0; line < NumLines; line++) begin
      job[line] = make_job(line, 12 + line, line == 2 ? 16 : 8, 16 + 4 * line, 2, delay0[line]);
    end
    job[1].window = 20;
    job[2].window = 16;
    job[2].delays = 1;
    job[3].window = 24;

    // Four lines queued back to back, with a second job of line 1 among them
    for (int line = 0; line < 3; line++) submit(job[line]);
    offer(job[1], refused);
    check(refused, "second job of line 1 was taken");
    submit(job[3]);

    // Abort line 2 in the queue and line 0 while it runs
    wait_first_read(0);
    abort_line(2);
    repeat (200) @(negedge clk);
    check(line_busy[0] && pending[0].job.line == 0, "line 0 finished before its abort");
    done_before = line_done_count[0];
    abort_line(0);

    // Line 0 may queue again from the cycle after its done pulse
    wait_done(0, done_before);
    job[0].gen = 4'd3;
    submit(job[0]);
    wait_idle();

    // Abort during the staging writes
    load_loop(3, 55, LoopTail, 8, 16, 1, delay0[3]);
    job[3] = make_job(3, 5, 8, 16, 1, delay0[3]);
    check(expected_result(job[3]).status == SLV_OK, "model ends the abort case without taps");
    done_before = line_done_count[3];
    submit(job[3]);
    arm_wait("tap write 4");
    while (line_done_count[3] == done_before &&
           (pending.size() == 0 || pending[0].taps_written < 5)) begin
      @(negedge clk);
    end
    disarm_wait();
    abort_line(3);
    wait_idle();
    check(last_done.abort_cycle >= 0 && last_done.taps_written < TapsMax,
          "the abort during the staging writes did not land");
  endtask

  task automatic case_reset();
    int delay0;
    int count_before;
    gmb_slv_job_t job;
    load_loop(0, 61, LoopTail, 8, 16, 2, delay0);
    load_loop(1, 62, LoopTail, 8, 16, 2, delay0);
    submit(make_job(0, 1, 8, 16, 2, delay0));
    submit(make_job(1, 1, 8, 16, 2, delay0));
    wait_first_read(0);
    repeat (50) @(negedge clk);
    apply_reset(3);

    // A job in the first cycle out of reset
    job = make_job(1, 2, 8, 16, 2, delay0);
    count_before = offer_count;
    submit(job);
    check(offer_count == count_before + 1 && cycle == reset_end_cycle + 1,
          "job not taken in the first cycle after reset");
    wait_idle();
  endtask

  // A normal or zero binary32 value as a real
  function automatic real fp_to_real(input fp_t value);
    real magnitude;
    int  exponent;
    if (value[FpWidth-2-:FpExpWidth] == '0) return 0.0;
    magnitude = 1.0 + real'(value[FpFracWidth-1:0]) / real'(1 << FpFracWidth);
    exponent  = int'(value[FpWidth-2-:FpExpWidth]) - int'(FpBias);
    for (int step = 0; step < exponent; step++) magnitude = magnitude * 2.0;
    for (int step = 0; step > exponent; step--) magnitude = magnitude / 2.0;
    return value[FpWidth-1] ? -magnitude : magnitude;
  endfunction

  // Loops of the model's accuracy run, bit-exact against the model through the
  // scoreboard, with the residual bound checked on the solver's own result
  task automatic case_accuracy(input int count);
    int file;
    int fields;
    int loop;
    int seed;
    int kind;
    int taps;
    int window;
    int delays;
    int delay0;
    int saturated;
    int ran;
    real snr_db;
    real norm_squared;
    real element;
    string line;
    string path;
    gmb_slv_job_t job;
    longint words[CorWords];
    if (!$value$plusargs("ACCURACY_CASES=%s", path)) path = AccuracyCases;
    file = $fopen(path, "r");
    check(file != 0, {"cannot open ", path});
    ran = 0;
    while (file != 0 && ran < count && !$feof(
        file
    )) begin
      void'($fgets(line, file));
      if (line.len() == 0 || line[0] == "#") continue;
      fields =
          $sscanf(line, "%d %d %d %d %d %d %f", loop, seed, kind, taps, window, delays, snr_db);
      check(fields == 7, {"unparsed accuracy loop: ", line});
      if (fields != 7) break;
      saturated = gmb_slv_dpi_loop_real(seed, kind, taps, window, delays, AccuracyLog2n,
                                        AccuracyAvgExp, 0, snr_db, delay0, words);
      check(saturated == 0, $sformatf(
            "accuracy loop %0d saturated %0d accumulators", loop, saturated));
      cor_mem[ran%NumLines] = words;
      job = make_job(ran % NumLines, ran % 16, taps, window, delays, delay0);
      job.cor_exp = ExpWidth'(AccuracyAvgExp);
      run_job(job);
      check(last_done.job == job, $sformatf("accuracy loop %0d did not end", loop));
      if (last_done.result.status == SLV_OK) begin
        check(!fp_less(ResidualBound, last_done.result.residual), $sformatf(
              "accuracy loop %0d: residual %h above 2^-6", loop, last_done.result.residual));

        // Unit norm of the eigenvector that the solver kept for the taps
        norm_squared = 0.0;
        for (int j = 0; j < window; j++) begin
          element = fp_to_real(u_dut.u_data.b_best_q[j]);
          norm_squared += element * element;
        end
        check(
            (norm_squared ** 0.5 - 1.0) <= window * NormUlp
              && (1.0 - norm_squared ** 0.5) <= window * NormUlp,
            $sformatf("accuracy loop %0d: |b| = %.9f", loop, norm_squared ** 0.5));
      end
      $display("GMB-SLV-ACCURACY loop=%0d taps=%0d window=%0d delays=%0d %s cycles=%0d", loop,
               taps, window, delays, show_result(last_done.result), last_duration);
      ran++;
    end
    if (file != 0) $fclose(file);
    check(ran == count, $sformatf("%0d of %0d accuracy loops run", ran, count));
  endtask

  task automatic case_budget(output longint cycles_per_delay);
    int delay0;
    longint single_delay;
    gmb_slv_job_t job;
    load_loop(2, 71, LoopTail, 32, 128, 2, delay0);
    job = make_job(2, 1, 32, 128, 1, delay0);
    run_job(job);
    single_delay = last_duration;
    job.delays = 2;
    job.gen = 2;
    run_job(job);
    cycles_per_delay = last_duration - single_delay;
    $display("budget job cycles: one delay %0d, two delays %0d", single_delay, last_duration);
    check(cycles_per_delay <= BudgetCyclesPerDelay, $sformatf(
          "%0d cycles per delay, budget %0d", cycles_per_delay, BudgetCyclesPerDelay));
  endtask

  initial begin
    longint cycles_per_delay;
    int accuracy_count;
    cycle = 0;
    rst_n = 1'b0;
    rst_n_last = 1'b1;
    exhausted_delays = 0;
    retried_delays = 0;
    cycle_limit = CycleLimit;
    wait_deadline = cycle_limit;
    check_count = 0;
    error_count = 0;
    done_count = 0;
    refused_count = 0;
    single_refused_count = 0;
    idle_inputs();
    @(negedge clk);
    apply_reset(4);

    // The whole accuracy set runs alone, behind its own target
    if ($value$plusargs("ACCURACY=%d", accuracy_count)) begin
      cycle_limit = AccuracyCycleLimit;
      disarm_wait();
      case_accuracy(accuracy_count);
      repeat (16) @(negedge clk);
      finish_test();
    end

    case_refusals();
    case_random_loops();
    case_best_not_last();
    case_singular_lines();
    case_retry_and_failed_delays();
    case_queue_and_aborts();
    case_reset();
    case_budget(cycles_per_delay);
    $display("GMB-SLV cycles_per_delay=%0d", cycles_per_delay);
    case_accuracy(AccuracyUnitCases);

    repeat (16) @(negedge clk);
    check(pending.size() == 0, "jobs left in the queue");
    finish_test();
  end

endmodule
