// One Goertzel engine, its stimulus and its bin checks

module tb_goertzel_harness
  import gmb_pkg::*;
  import gmb_trk_pkg::*;
#(
    parameter int unsigned NUM_LINES        = 1,
    parameter int unsigned SAMPLES_PER_BEAT = 2,
    parameter int unsigned FRAME_CYCLES     = 8
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned error_count,
    output int unsigned check_count
);

  import "DPI-C" function void tb_gz_samples(
    input  int kind,
    input  int log2n,
    input  int k,
    input  int seed,
    output int samples[16384]
  );
  import "DPI-C" function void tb_gz_coef(
    input int log2n,
    input int k,
    output longint cos36,
    output longint sin36
  );
  import "DPI-C" function void tb_gz_dft(
    input  int  log2n,
    input  int  samples  [16384],
    input  int  k,
    output real re,
    output real im,
    output real tolerance
  );

  localparam int unsigned SamplesMax = 16384;
  localparam int KindTone = 0;
  localparam int KindRandom = 1;
  localparam int KindWorst = 2;
  localparam int KindOffBin = 3;

  typedef struct {
    int kind;
    int kind_tone;
    int seed;
  } symbol_t;

  typedef struct {
    int      log2n;
    int      ce;
    int      lead;
    int      pilot[PilotsMax];
    symbol_t symbols[$];
  } line_plan_t;

  typedef struct {
    real re;
    real im;
    real tolerance;
    int  tone;
    int  log2n;
  } expect_t;

  logic                                      gz_valid;
  gz_entry_t                                 gz_entry;
  logic                                      gz_ready;
  coef_t      [NUM_LINES-1:0][PilotsMax-1:0] coef_cos;
  coef_t      [NUM_LINES-1:0][PilotsMax-1:0] coef_sin;
  logic                                      bin_valid;
  logic       [LineWidth-1:0]                bin_line;
  logic                                      bin_pilot;
  logic                                      bin_imag;
  bin_t                                      bin_value;

  gz_sample_t                                stream     [ NUM_LINES] [        $];
  expect_t                                   expected   [ NUM_LINES] [PilotsMax] [$];
  real                                       bin_re_seen[ NUM_LINES] [PilotsMax];
  int                                        samples    [SamplesMax];

  gmb_trk_goertzel #(
      .NUM_LINES       (NUM_LINES),
      .SAMPLES_PER_BEAT(SAMPLES_PER_BEAT)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .gz_valid (gz_valid),
      .gz_entry (gz_entry),
      .gz_ready (gz_ready),
      .coef_cos (coef_cos),
      .coef_sin (coef_sin),
      .bin_valid(bin_valid),
      .bin_line (bin_line),
      .bin_pilot(bin_pilot),
      .bin_imag (bin_imag),
      .bin_value(bin_value)
  );

  // Stream of one line: lead-in, then per symbol its discarded and kept samples
  task automatic build_line(input int line, input line_plan_t plan);
    gz_sample_t entry;
    int size;
    longint cos36;
    longint sin36;
    expect_t want;
    size = 1 << plan.log2n;
    for (int pilot = 0; pilot < PilotsMax; pilot++) begin
      tb_gz_coef(plan.log2n, plan.pilot[pilot], cos36, sin36);
      coef_cos[line][pilot] = coef_t'(cos36);
      coef_sin[line][pilot] = coef_t'(sin36);
    end
    for (int i = 0; i < plan.lead; i++) begin
      entry = '{kept: 1'b0, first: 1'b0, last: 1'b0, value: TeqOutWidth'($urandom)};
      stream[line].push_back(entry);
    end
    foreach (plan.symbols[s]) begin
      for (int i = 0; i < plan.ce; i++) begin
        entry = '{kept: 1'b0, first: 1'b0, last: 1'b0, value: TeqOutWidth'($urandom)};
        stream[line].push_back(entry);
      end
      tb_gz_samples(plan.symbols[s].kind, plan.log2n, plan.symbols[s].kind_tone,
                    plan.symbols[s].seed, samples);
      for (int n = 0; n < size; n++) begin
        entry = '{
            kept: 1'b1,
            first: (n == 0),
            last: (n == size - 1),
            value: TeqOutWidth'(samples[n])
        };
        stream[line].push_back(entry);
      end
      for (int pilot = 0; pilot < PilotsMax; pilot++) begin
        tb_gz_dft(plan.log2n, samples, plan.pilot[pilot], want.re, want.im, want.tolerance);
        want.tone  = plan.pilot[pilot];
        want.log2n = plan.log2n;
        expected[line][pilot].push_back(want);
      end
    end
    while (stream[line].size() % SAMPLES_PER_BEAT != 0) begin
      entry = '{kept: 1'b0, first: 1'b0, last: 1'b0, value: '0};
      stream[line].push_back(entry);
    end
  endtask

  // Each line is owed one beat per frame, sent at a random cycle of the frame
  // or at once when a collision has left it behind
  task automatic drive_streams();
    int slot_of_line[NUM_LINES];
    int owed[NUM_LINES];
    int left;
    int chosen;
    foreach (owed[line]) owed[line] = 0;
    do begin
      for (int line = 0; line < NUM_LINES; line++) begin
        slot_of_line[line] = (NUM_LINES == 1) ? 0 : $urandom_range(FRAME_CYCLES - 1);
        if (stream[line].size() > owed[line] * SAMPLES_PER_BEAT) owed[line]++;
      end
      for (int cycle = 0; cycle < FRAME_CYCLES; cycle++) begin
        chosen = -1;
        for (int line = 0; line < NUM_LINES; line++) begin
          if (chosen < 0 && owed[line] > 0 && (cycle >= slot_of_line[line] || owed[line] > 1)) begin
            chosen = line;
          end
        end
        gz_valid <= (chosen >= 0);
        if (chosen >= 0) begin
          gz_entry.line <= LineWidth'(chosen);
          for (int j = 0; j < SamplesPerBeatMax; j++) begin
            gz_entry.sample[j] <= (j < SAMPLES_PER_BEAT) ? stream[chosen].pop_front() : '0;
          end
          owed[chosen]--;
        end
        @(posedge clk);
      end
      left = 0;
      for (int line = 0; line < NUM_LINES; line++) left += stream[line].size();
    end while (left != 0);
    gz_valid <= 1'b0;
  endtask

  // Compare each bin with the DFT
  always @(posedge clk) begin
    if (rst_n && bin_valid) begin
      automatic int line = int'(bin_line);
      automatic int pilot = int'(bin_pilot);
      automatic real seen = real'(bin_value);
      automatic expect_t want;
      automatic real error_re;
      automatic real error_im;
      automatic real error_abs;
      if (expected[line][pilot].size() == 0) begin
        $error("line %0d pilot %0d: bin with no symbol expected", line, pilot);
        error_count++;
      end else if (!bin_imag) begin
        bin_re_seen[line][pilot] = seen;
      end else begin
        want = expected[line][pilot].pop_front();
        error_re = bin_re_seen[line][pilot] - want.re;
        error_im = seen - want.im;
        error_abs = $sqrt(error_re * error_re + error_im * error_im);
        check_count++;
        if (error_abs > want.tolerance) begin
          $error(
              "line %0d pilot %0d N=2^%0d k=%0d: bin (%0.1f, %0.1f), DFT (%0.1f, %0.1f), error %0.1f over %0.1f",
              line, pilot, want.log2n, want.tone, bin_re_seen[line][pilot], seen, want.re, want.im,
              error_abs, want.tolerance);
          error_count++;
        end
      end
    end
  end

  // A full queue would lose samples
  always @(posedge clk) begin
    if (rst_n && gz_valid && !gz_ready) begin
      $error("queue full with a beat waiting");
      error_count++;
    end
  end

  task automatic run_round(input line_plan_t plans[NUM_LINES]);
    int pending;
    for (int line = 0; line < NUM_LINES; line++) build_line(line, plans[line]);
    drive_streams();
    pending = 1;
    for (int wait_cycles = 0; wait_cycles < 200 && pending != 0; wait_cycles++) begin
      @(posedge clk);
      pending = 0;
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int pilot = 0; pilot < PilotsMax; pilot++) pending += expected[line][pilot].size();
      end
    end
    if (pending != 0) begin
      $error("%0d bins never came", pending);
      error_count++;
    end
  endtask

  function automatic line_plan_t plan(input int log2n, input int ce, input int lead,
                                      input int pilot0, input int pilot1);
    plan.log2n = log2n;
    plan.ce = ce;
    plan.lead = lead;
    plan.pilot[0] = pilot0;
    plan.pilot[1] = pilot1;
    plan.symbols.delete();
  endfunction

  function automatic symbol_t sym(input int kind, input int kind_tone, input int seed);
    sym = '{kind: kind, kind_tone: kind_tone, seed: seed};
  endfunction

  initial begin
    line_plan_t plans[NUM_LINES];
    done = 1'b0;
    error_count = 0;
    check_count = 0;
    gz_valid = 1'b0;
    gz_entry = '0;
    coef_cos = '0;
    coef_sin = '0;
    wait (rst_n);
    repeat (4) @(posedge clk);

    if (NUM_LINES == 1) begin
      // Highest tone at full scale, and the state bound at both ends
      plans[0] = plan(14, 0, 0, 8191, 1);
      plans[0].symbols.push_back(sym(KindTone, 8191, 1));
      plans[0].symbols.push_back(sym(KindWorst, 8191, 2));
      run_round(plans);
      plans[0] = plan(14, 3, 1, 1, 4099);
      plans[0].symbols.push_back(sym(KindWorst, 1, 3));
      plans[0].symbols.push_back(sym(KindRandom, 0, 4));
      run_round(plans);

      // Symbols back to back, the boundary inside a beat
      plans[0] = plan(9, 0, 1, 255, 1);
      plans[0].symbols.push_back(sym(KindWorst, 255, 5));
      plans[0].symbols.push_back(sym(KindTone, 255, 6));
      plans[0].symbols.push_back(sym(KindOffBin, 1, 7));
      run_round(plans);
      plans[0] = plan(12, 7, 0, 1000, 2047);
      plans[0].symbols.push_back(sym(KindOffBin, 2047, 8));
      plans[0].symbols.push_back(sym(KindRandom, 0, 9));
      run_round(plans);
    end else begin
      // Four lines at once, each at its own size
      plans[0] = plan(13, 0, 0, 4095, 1);
      plans[0].symbols.push_back(sym(KindTone, 4095, 11));
      plans[1] = plan(9, 2, 3, 255, 100);
      for (int s = 0; s < 4; s++) plans[1].symbols.push_back(sym(s, 255, 12 + s));
      plans[2] = plan(12, 0, 1, 1, 2047);
      plans[2].symbols.push_back(sym(KindWorst, 1, 17));
      plans[2].symbols.push_back(sym(KindWorst, 2047, 18));
      plans[3] = plan(11, 5, 0, 1023, 512);
      for (int s = 0; s < 4; s++) plans[3].symbols.push_back(sym(KindOffBin, 512, 19 + s));
      run_round(plans);
      for (int line = 0; line < NUM_LINES; line++) begin
        plans[line] = plan(10, line, line, 511 - line, 1 + line);
        for (int s = 0; s < 3; s++) plans[line].symbols.push_back(sym(s, 511 - line, 30 + s));
      end
      run_round(plans);
    end
    done = 1'b1;
  end

endmodule
