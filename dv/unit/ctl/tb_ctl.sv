// Unit testbench of the training sequencer registers and steps

module tb_ctl;
  import gmb_pkg::*;
  import gmb_ctl_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Log2nMax = 14;
  localparam int unsigned SolverDelay = 25;
  localparam int unsigned Adjust = 32'h7FFC;
  localparam int unsigned DataSeq = 300;
  localparam int unsigned StepsAll = 7;

  // Register offsets and fields as software sees them
  localparam logic [7:0] OffsetTseqCfg = 8'hB0;
  localparam logic [7:0] OffsetTseqCmd = 8'hB4;
  localparam logic [7:0] OffsetTseqStatus = 8'hB8;
  localparam logic [7:0] OffsetTseqData = 8'hBC;
  localparam logic [7:0] OffsetTseqIrqStatus = 8'hC0;

  typedef enum int {
    CMD_COR,
    CMD_JOB,
    CMD_SWITCH,
    CMD_TRAIN,
    CMD_REF,
    CMD_FRAME,
    CMD_ARM,
    CMD_ADAPT
  } command_e;

  logic                               clk;
  logic                               rst_n;

  ctl_reg_access_t                    access;
  logic                               write_request;
  logic                               write_accept;
  logic                               soft_reset;
  logic                               disable_now;
  logic                               seq_refused;
  logic            [ApbDataWidth-1:0] seq_rdata;

  // Line around the sequencer
  logic                               enable;
  logic                               slv_busy;
  logic                               bank_pending;
  logic                               offset_pending;
  logic                               cor_busy;
  logic                               train_busy;
  logic                               epower_busy;
  logic                               train_averaged;
  logic                               ref_pending;
  logic                               frame_pending;
  logic                               load_armed;
  logic            [  Log2nWidth-1:0] frame_log2n;
  logic            [     CeWidth-1:0] frame_ce;
  logic            [  EpochWidth-1:0] epoch;
  logic            [    SeqWidth-1:0] seq;
  logic                               cor_done;
  logic                               cor_saturated;
  logic                               job_end;
  logic                               job_fail;
  logic                               train_done;
  logic                               frame_applied;
  logic                               load_swapped;
  logic                               adapt;

  ctl_tseq_cmd_t                      tseq_cmd;
  ctl_tseq_data_t                     data_mode;
  logic                               tseq_busy;
  logic                               tseq_late;
  logic                               tseq_done_event;
  logic                               tseq_failed_event;
  logic                               seq_irq_pending;

  int                                 timer             [8];
  command_e                           issued            [$];
  int unsigned                        errors;
  int unsigned                        checks;
  int unsigned                        done_events;
  int unsigned                        failed_events;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  assign write_accept = write_request && !seq_refused;

  gmb_ctl_seq #(
      .LOG2N_MAX(Log2nMax)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_reg_access   (access),
      .write_request    (write_request),
      .write_accept     (write_accept),
      .soft_reset_accept(soft_reset),
      .disable_accept   (disable_now),
      .seq_refused      (seq_refused),
      .seq_rdata        (seq_rdata),
      .line_enable      (enable),
      .slv_busy         (slv_busy),
      .bank_pending     (bank_pending),
      .offset_pending   (offset_pending),
      .cor_busy         (cor_busy),
      .train_busy       (train_busy),
      .epower_busy      (epower_busy),
      .train_averaged   (train_averaged),
      .ref_pending      (ref_pending),
      .frame_pending    (frame_pending),
      .load_armed       (load_armed),
      .frame_log2n      (frame_log2n),
      .frame_ce         (frame_ce),
      .slv_delay        (CorDelay0Width'(SolverDelay)),
      .line_epoch       (epoch),
      .line_seq         (seq),
      .line_locked      (1'b1),
      .cor_ctl_done     (cor_done),
      .cor_ctl_saturated(cor_saturated),
      .job_end          (job_end),
      .job_ok           (job_end && !job_fail),
      .train_done       (train_done),
      .frame_applied    (frame_applied),
      .load_swapped     (load_swapped),
      .tseq_cmd         (tseq_cmd),
      .data_mode        (data_mode),
      .tseq_busy        (tseq_busy),
      .tseq_late        (tseq_late),
      .tseq_done_event  (tseq_done_event),
      .tseq_failed_event(tseq_failed_event),
      .seq_irq_pending  (seq_irq_pending)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // Units: each command starts the unit's own work, which ends a fixed time
  // later with the event the sequencer waits for
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cor_busy       <= 1'b0;
      slv_busy       <= 1'b0;
      bank_pending   <= 1'b0;
      offset_pending <= 1'b0;
      train_busy     <= 1'b0;
      train_averaged <= 1'b0;
      ref_pending    <= 1'b0;
      frame_pending  <= 1'b0;
      load_armed     <= 1'b0;
      frame_log2n    <= 5'(Log2nMax);
      frame_ce       <= '0;
      epoch          <= '0;
      seq            <= 16'(DataSeq - 1);
      adapt          <= 1'b0;
      cor_done       <= 1'b0;
      job_end        <= 1'b0;
      train_done     <= 1'b0;
      frame_applied  <= 1'b0;
      load_swapped   <= 1'b0;
      foreach (timer[command]) timer[command] = 0;
    end else begin
      cor_done      <= 1'b0;
      job_end       <= 1'b0;
      train_done    <= 1'b0;
      frame_applied <= 1'b0;
      load_swapped  <= 1'b0;

      foreach (timer[command]) begin
        if (timer[command] > 0) timer[command] = timer[command] - 1;
      end

      if (tseq_cmd.cor_start) begin
        issued.push_back(CMD_COR);
        cor_busy <= 1'b1;
        timer[int'(CMD_COR)] = 20;
      end else if (cor_busy && (timer[int'(CMD_COR)] == 1)) begin
        cor_busy <= 1'b0;
        cor_done <= 1'b1;
      end

      if (tseq_cmd.job_start) begin
        issued.push_back(CMD_JOB);
        slv_busy <= 1'b1;
        timer[int'(CMD_JOB)] = 30;
      end else if (slv_busy && (timer[int'(CMD_JOB)] == 1)) begin
        slv_busy <= 1'b0;
        job_end  <= 1'b1;
      end

      if (tseq_cmd.bank_switch) begin
        issued.push_back(CMD_SWITCH);
        check(tseq_cmd.offset == 15'((SolverDelay + Adjust) % 32768), "switch offset");
        bank_pending   <= 1'b1;
        offset_pending <= 1'b1;
        timer[int'(CMD_SWITCH)] = 12;
      end else if (bank_pending && (timer[int'(CMD_SWITCH)] == 6)) begin
        offset_pending <= 1'b0;
        epoch          <= epoch + 1'b1;
      end else if (bank_pending && (timer[int'(CMD_SWITCH)] == 1)) begin
        bank_pending <= 1'b0;
      end

      if (tseq_cmd.train_start) begin
        issued.push_back(CMD_TRAIN);
        check(tseq_cmd.train_epoch == epoch, "averaging epoch is the switch's");
        check(!train_busy, "training started twice");
        train_busy <= 1'b1;
        timer[int'(CMD_TRAIN)] = 40;
      end else if (train_busy && !train_averaged && (timer[int'(CMD_TRAIN)] == 1)) begin
        train_averaged <= 1'b1;
      end

      if (tseq_cmd.ref_send) begin
        issued.push_back(CMD_REF);
        check(train_averaged, "reference requested before the average");
        ref_pending <= 1'b1;
        timer[int'(CMD_REF)] = 15;
      end else if (ref_pending && (timer[int'(CMD_REF)] == 1)) begin
        ref_pending    <= 1'b0;
        train_busy     <= 1'b0;
        train_averaged <= 1'b0;
        train_done     <= 1'b1;
      end

      if (tseq_cmd.frame_load) begin
        issued.push_back(CMD_FRAME);
        frame_log2n   <= tseq_cmd.frame_log2n;
        frame_ce      <= tseq_cmd.frame_ce;
        frame_pending <= 1'b1;
        timer[int'(CMD_FRAME)] = 10;
      end else if (frame_pending && (timer[int'(CMD_FRAME)] == 1)) begin
        frame_pending <= 1'b0;
        frame_applied <= 1'b1;
        seq           <= 16'(DataSeq);
      end

      if (tseq_cmd.load_arm) begin
        issued.push_back(CMD_ARM);
        check(frame_applied, "loading swap armed outside the frame change's cycle");
        check(tseq_cmd.load_seq == 16'(DataSeq), "loading swap target");
        load_armed <= 1'b1;
        timer[int'(CMD_ARM)] = 8;
      end else if (load_armed && (timer[int'(CMD_ARM)] == 1)) begin
        load_armed   <= 1'b0;
        load_swapped <= 1'b1;
      end

      if (tseq_cmd.adapt_set) begin
        issued.push_back(CMD_ADAPT);
        check(load_swapped || frame_applied, "adaptation set outside its event");
        adapt <= 1'b1;
      end

      if (soft_reset) begin
        cor_busy       <= 1'b0;
        train_busy     <= 1'b0;
        train_averaged <= 1'b0;
        ref_pending    <= 1'b0;
        load_armed     <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (tseq_done_event) done_events++;
      if (tseq_failed_event) failed_events++;
    end
  end

  // Register access, judged in its one access cycle
  task automatic reg_write(input logic [7:0] offset, input logic [31:0] data, output bit refused);
    @(negedge clk);
    access.reg_offset = offset;
    access.write      = 1'b1;
    access.wdata      = data;
    access.strb       = '1;
    write_request     = 1'b1;
    #1ns;
    refused = seq_refused;
    @(negedge clk);
    write_request = 1'b0;
    access.write  = 1'b0;
  endtask

  task automatic reg_read(input logic [7:0] offset, output logic [31:0] data);
    @(negedge clk);
    access.reg_offset = offset;
    access.write      = 1'b0;
    #1ns;
    data = seq_rdata;
  endtask

  function automatic logic [31:0] start_word(input int first, input int last);
    return 32'(1 | (first << TseqCmdFirstLow) | (last << TseqCmdLastLow));
  endfunction

  task automatic expect_write(input logic [7:0] offset, input logic [31:0] data,
                              input bit refused_expected, input string what);
    bit refused;
    reg_write(offset, data, refused);
    check(refused == refused_expected, $sformatf("%s: refused %0b", what, refused));
  endtask

  task automatic wait_idle();
    int cycles = 0;
    while (tseq_busy && (cycles < 2000)) begin
      @(posedge clk);
      cycles++;
    end
    check(!tseq_busy, "sequence still busy");
  endtask

  task automatic pulse_disable();
    @(negedge clk);
    disable_now = 1'b1;
    @(negedge clk);
    disable_now = 1'b0;
  endtask

  task automatic pulse_soft_reset();
    @(negedge clk);
    soft_reset = 1'b1;
    @(negedge clk);
    soft_reset = 1'b0;
  endtask

  function automatic bit same_commands(input command_e expected[$]);
    if (issued.size() != expected.size()) return 1'b0;
    foreach (expected[index]) begin
      if (issued[index] != expected[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic clear_events();
    bit refused;
    reg_write(OffsetTseqIrqStatus, '1, refused);
    issued.delete();
    done_events   = 0;
    failed_events = 0;
  endtask

  task automatic expect_status(input int step, input bit failed, input logic [31:0] irq,
                               input string what);
    logic [31:0] value;
    reg_read(OffsetTseqStatus, value);
    check(value[TseqStatusBusyBit] == 1'b0, {what, ": BUSY"});
    check(value[TseqStatusDoneBit] == 1'b1, {what, ": DONE"});
    check(value[TseqStatusFailedBit] == failed, {what, ": FAILED"});
    check(value[TseqStatusStepLow+:3] == 3'(step), $sformatf(
          "%s: STEP %0d", what, value[TseqStatusStepLow+:3]));
    reg_read(OffsetTseqIrqStatus, value);
    check(value == irq, $sformatf("%s: TSEQ_IRQ_STATUS 0x%04h", what, value));
    check(done_events == (failed ? 0 : 1), {what, ": TSEQ_DONE events"});
    check(failed_events == (failed ? 1 : 0), {what, ": TSEQ_FAILED events"});
  endtask

  initial begin
    command_e expected[$];
    logic [31:0] value;

    errors        = 0;
    checks        = 0;
    done_events   = 0;
    failed_events = 0;
    access        = '0;
    write_request = 1'b0;
    soft_reset    = 1'b0;
    disable_now   = 1'b0;
    enable        = 1'b0;
    epower_busy   = 1'b0;
    cor_saturated = 1'b0;
    job_fail      = 1'b0;
    rst_n         = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Setup, and a start on a disabled line
    expect_write(OffsetTseqCfg, Adjust, 1'b0, "TSEQ_CFG");
    expect_write(OffsetTseqData, 32'h0400_000D, 1'b0, "TSEQ_DATA out of range");
    expect_write(OffsetTseqData, 32'h0400_0008, 1'b1, "TSEQ_DATA with LOG2N 8");
    expect_write(OffsetTseqData, 32'h3140_000D, 1'b0, "TSEQ_DATA with swap and adapt");
    expect_write(OffsetTseqCmd, start_word(1, 7), 1'b1, "start on a disabled line");
    enable = 1'b1;

    // Start refusals by range
    expect_write(OffsetTseqCmd, start_word(5, 3), 1'b1, "FIRST after LAST");
    expect_write(OffsetTseqCmd, start_word(6, 6), 1'b1, "REFERENCE without an average");
    train_busy = 1'b1;
    expect_write(OffsetTseqCmd, start_word(4, 5), 1'b1, "AVERAGE while training");
    train_busy = 1'b0;
    frame_pending = 1'b1;
    expect_write(OffsetTseqCmd, start_word(5, 5), 1'b1, "late range with FRAME_PENDING");
    frame_pending = 1'b0;
    load_armed = 1'b1;
    expect_write(OffsetTseqCmd, start_word(7, 7), 1'b1, "DATA with swap while LOAD_ARMED");
    load_armed = 1'b0;
    expect_write(OffsetTseqData, 32'h3000_000E, 1'b0, "TSEQ_DATA equal to FRAME");
    expect_write(OffsetTseqCmd, start_word(7, 7), 1'b1, "DATA without a frame change");
    expect_write(OffsetTseqData, 32'h3140_000D, 1'b0, "TSEQ_DATA back");
    expect_write(OffsetTseqCmd, 32'h0000_0770, 1'b0, "TSEQ_CMD without START");
    check(!tseq_busy, "a write without START started the sequence");

    // Every step in order
    clear_events();
    expect_write(OffsetTseqCmd, start_word(1, 7), 1'b0, "full start");
    check(tseq_busy && tseq_late, "full sequence runs with the late refusals");
    expect_write(OffsetTseqCmd, start_word(1, 7), 1'b1, "second start");
    expect_write(OffsetTseqData, 32'h0000_000D, 1'b1, "TSEQ_DATA while running");
    expect_write(OffsetTseqCfg, 0, 1'b1, "TSEQ_CFG while running");
    wait_idle();
    expected = {CMD_COR, CMD_JOB, CMD_SWITCH, CMD_TRAIN, CMD_REF, CMD_FRAME, CMD_ARM, CMD_ADAPT};
    check(same_commands(expected), $sformatf("command order %p", issued));
    check(adapt, "ADAPT set at the end");
    expect_status(7, 1'b0, 32'h007F, "full sequence");
    check(seq_irq_pending == 1'b0, "per-step interrupts are not enabled");

    // Default range and one step alone
    clear_events();
    expect_write(OffsetTseqCmd, 32'h1, 1'b0, "default start");
    check(!tseq_late, "default range ends at SWITCH");
    wait_idle();
    expected = {CMD_COR, CMD_JOB, CMD_SWITCH};
    check(same_commands(expected), $sformatf("default command order %p", issued));
    expect_status(4, 1'b0, 32'h000F, "default range");

    clear_events();
    expect_write(OffsetTseqCmd, start_word(4, 4), 1'b0, "SWITCH alone");
    wait_idle();
    expected = {CMD_SWITCH};
    check(same_commands(expected), "SWITCH alone issues only the switch");
    expect_status(4, 1'b0, 32'h0008, "SWITCH alone");

    // Failures: saturation, solver result and a disable
    clear_events();
    cor_saturated = 1'b1;
    expect_write(OffsetTseqCmd, start_word(2, 5), 1'b0, "start to saturate");
    wait_idle();
    cor_saturated = 1'b0;
    expect_status(2, 1'b1, 32'h0200, "saturated correlation");

    clear_events();
    job_fail = 1'b1;
    expect_write(OffsetTseqCmd, start_word(1, 4), 1'b0, "start to fail the job");
    wait_idle();
    job_fail = 1'b0;
    expect_status(3, 1'b1, 32'h0403, "failed job");

    clear_events();
    expect_write(OffsetTseqData, 32'h3140_000C, 1'b0, "TSEQ_DATA for the next run");
    expect_write(OffsetTseqCmd, start_word(1, 7), 1'b0, "start to disable");
    wait (issued.size() == 4);
    pulse_disable();
    enable = 1'b0;
    check(!tseq_busy, "disable ends the sequence");
    expect_status(5, 1'b1, 32'h100F, "disable in AVERAGE");
    check(train_busy, "a disable leaves the training it started");
    enable = 1'b1;
    pulse_soft_reset();

    // A soft reset ends the sequence without an event
    clear_events();
    expect_write(OffsetTseqCmd, start_word(3, 3), 1'b0, "start to soft-reset");
    pulse_soft_reset();
    check(!tseq_busy, "soft reset ends the sequence");
    reg_read(OffsetTseqIrqStatus, value);
    check(value == '0, "soft reset raises no step event");
    check(done_events == 0 && failed_events == 0, "soft reset raises no sequence event");
    wait (!slv_busy);

    $display("%0d checks, %0d errors", checks, errors);
    if ((errors == 0) && (checks > 50)) begin
      $display("GMB-RESULT PASS ctl checks=%0d", checks);
    end else begin
      $display("GMB-RESULT FAIL ctl");
      $fatal(1, "tb_ctl failed");
    end
    $finish;
  end

endmodule
