// =============================================================================
// tb_comp.sv : compensator unit testbench
// =============================================================================

module tb_comp;

  // ---------------------------------------------------------------------------
  // Case file operations
  // ---------------------------------------------------------------------------
  localparam int OP_SAMPLE = 0;
  localparam int OP_RUN = 1;
  localparam int OP_ARM = 2;
  localparam int OP_CLAMP = 3;
  localparam int OP_BANK = 4;
  localparam int OP_END = 5;
  localparam int OP_CONFIG = 6;
  localparam int OP_PRESET = 7;

  localparam int FIELDS = 11;
  localparam int MAX_BANKS = 16;
  localparam int WATCHDOG = 1000;

  typedef struct {
    int cycle;
    int op;
    int rail;
    int v[8];
  } op_t;

  typedef struct {
    int cycle;
    int sample_cycle;
    int duty;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and stimulus nets
  // ---------------------------------------------------------------------------
  logic         clk;
  // Reset is asynchronous in the devices and a disable condition in the checker
  /* verilator lint_off SYNCASYNCNET */
  logic         rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [  1:0] err_vld;
  logic [ 31:0] err;
  logic [  1:0] run;
  logic [  1:0] preset;
  logic [ 27:0] preset_duty;
  logic [191:0] coef;
  logic [  9:0] shift;
  logic [  1:0] commit;
  logic [ 13:0] umin;
  logic [ 13:0] umax;

  logic [  0:0] done1;
  logic [ 13:0] duty1;
  logic [  0:0] duty_vld1;
  logic [  1:0] done2;
  logic [ 27:0] duty2;
  logic [  1:0] duty_vld2;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Devices: one rail and two rails, rail 0 driven alike
  // ---------------------------------------------------------------------------
  bvr_comp #(
      .RAILS(1)
  ) u_dut1 (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bvr_fe_err_vld_i      (err_vld[0]),
      .bvr_fe_err_i          (err[15:0]),
      .bvr_seq_run_i         (run[0]),
      .bvr_seq_preset_i      (preset[0]),
      .bvr_seq_preset_duty_i (preset_duty[13:0]),
      .bvr_regs_coef_i       (coef[95:0]),
      .bvr_regs_shift_i      (shift[4:0]),
      .bvr_regs_commit_i     (commit[0]),
      .bvr_regs_umin_i       (umin),
      .bvr_regs_umax_i       (umax),
      .bvr_comp_commit_done_o(done1),
      .bvr_comp_duty_o       (duty1),
      .bvr_comp_duty_vld_o   (duty_vld1)
  );

  bvr_comp #(
      .RAILS(2)
  ) u_dut2 (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bvr_fe_err_vld_i      (err_vld),
      .bvr_fe_err_i          (err),
      .bvr_seq_run_i         (run),
      .bvr_seq_preset_i      (preset),
      .bvr_seq_preset_duty_i (preset_duty),
      .bvr_regs_coef_i       (coef),
      .bvr_regs_shift_i      (shift),
      .bvr_regs_commit_i     (commit),
      .bvr_regs_umin_i       (umin),
      .bvr_regs_umax_i       (umax),
      .bvr_comp_commit_done_o(done2),
      .bvr_comp_duty_o       (duty2),
      .bvr_comp_duty_vld_o   (duty_vld2)
  );

  bind bvr_comp bvr_comp_chk #(.RAILS(RAILS)) u_chk (.*);

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       test_name;
  string       case_dir;
  int unsigned seed;
  op_t         ops        [        $];
  int          rails_used;
  int          end_cycle;
  int          bank       [MAX_BANKS] [7];
  int          cycle;
  string       failure;
  int          checked;
  int          lat_min    [        2];
  int          lat_max    [        2];

  expect_t     expect_duty[        3] [$];  // DUT1 rail 0, DUT2 rail 0, DUT2 rail 1
  int          expect_done[        2];
  logic        armed      [        2];
  logic        drop       [        2];
  logic        run_prev   [        2];
  int          duty_prev  [        3];
  int          preset_at  [        2];
  int          preset_held[        2];

  function automatic void fail(string reason);
    if (failure == "") failure = reason;
  endfunction

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------
  task automatic load_case(string path);
    int  fd;
    int  count;
    op_t item;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST %s FAILED: cannot open %s", test_name, path);
      $finish;
    end
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d\n",
          item.cycle,
          item.op,
          item.rail,
          item.v[0],
          item.v[1],
          item.v[2],
          item.v[3],
          item.v[4],
          item.v[5],
          item.v[6],
          item.v[7]
      );
      if (count == FIELDS) ops.push_back(item);
      else if (count > 0) begin
        $display("TEST %s FAILED: bad line in %s", test_name, path);
        $finish;
      end
    end
    $fclose(fd);
  endtask

  function automatic logic [95:0] pack_bank(int id);
    logic [95:0] packed_bank;
    for (int k = 0; k < 6; k++) packed_bank[k*16+:16] = 16'(bank[id%MAX_BANKS][k]);
    return packed_bank;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks, in the middle of each cycle
  // ---------------------------------------------------------------------------
  task automatic check_rail(int slot, int rail, logic vld, int duty);
    expect_t front;
    if (expect_duty[slot].size() > 0) front = expect_duty[slot][0];
    else front.cycle = -1;

    if (vld) begin
      if (front.cycle != cycle)
        fail($sformatf("slot %0d rail %0d: unexpected duty update at cycle %0d", slot, rail, cycle
             ));
      else begin
        void'(expect_duty[slot].pop_front());
        if (duty != front.duty)
          fail($sformatf(
               "slot %0d rail %0d: duty %0d, expected %0d, sample at cycle %0d",
               slot,
               rail,
               duty,
               front.duty,
               front.sample_cycle
               ));
        checked++;
        if (cycle - front.sample_cycle < lat_min[rail]) lat_min[rail] = cycle - front.sample_cycle;
        if (cycle - front.sample_cycle > lat_max[rail]) lat_max[rail] = cycle - front.sample_cycle;
      end
    end else if (cycle == preset_at[rail]) begin
      if (duty != preset_held[rail])
        fail($sformatf("slot %0d rail %0d: duty %0d after the preset, expected %0d", slot, rail,
                       duty, preset_held[rail]));
    end else begin
      if (front.cycle == cycle)
        fail($sformatf("slot %0d rail %0d: no duty update at cycle %0d", slot, rail, cycle));
      if (duty != duty_prev[slot] && !(duty == 0 && !run_prev[rail]))
        fail($sformatf(
             "slot %0d rail %0d: duty changed without an update at cycle %0d", slot, rail, cycle));
    end
    if (!run_prev[rail] && duty != 0)
      fail($sformatf("slot %0d rail %0d: duty %0d while stopped", slot, rail, duty));
    duty_prev[slot] = duty;
  endtask

  task automatic check_done(int rail, logic done_a, logic done_b, logic check_b);
    if (done_a || (check_b && done_b)) begin
      if (!armed[rail]) fail($sformatf("rail %0d: commit done while not armed", rail));
      if (expect_done[rail] != cycle)
        fail($sformatf(
             "rail %0d: commit done at cycle %0d, expected %0d", rail, cycle, expect_done[rail]));
      if (check_b && done_a != done_b)
        fail($sformatf("rail %0d: devices disagree on commit done", rail));
      drop[rail] = 1'b1;
    end else if (armed[rail] && expect_done[rail] == cycle) begin
      fail($sformatf("rail %0d: commit done missing at cycle %0d", rail, cycle));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int next;
    int rail;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "comp_basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "dv/tests/cases";
    void'($urandom(seed));
    load_case({case_dir, "/", test_name, ".txt"});

    rails_used = 1;
    end_cycle  = 0;
    foreach (ops[i]) begin
      if (ops[i].op == OP_CONFIG) rails_used = ops[i].v[0];
      if (ops[i].op == OP_END) end_cycle = ops[i].cycle;
      if (ops[i].op == OP_BANK) for (int k = 0; k < 7; k++) bank[ops[i].v[0]][k] = ops[i].v[k+1];
      if (ops[i].op == OP_SAMPLE && ops[i].v[1] != 0) begin
        expect_t item;
        item.cycle        = ops[i].v[3];
        item.sample_cycle = ops[i].cycle;
        item.duty         = ops[i].v[2];
        if (ops[i].rail == 0) begin
          expect_duty[0].push_back(item);
          expect_duty[1].push_back(item);
        end else begin
          expect_duty[2].push_back(item);
        end
      end
    end
    if (end_cycle == 0) begin
      $display("TEST %s FAILED: case has no end", test_name);
      $finish;
    end

    failure = "";
    checked = 0;
    for (int r = 0; r < 2; r++) begin
      lat_min[r] = 1 << 30;
      lat_max[r] = 0;
      armed[r] = 1'b0;
      drop[r] = 1'b0;
      run_prev[r] = 1'b0;
      expect_done[r] = -1;
      preset_at[r] = -1;
      preset_held[r] = 0;
    end
    for (int s = 0; s < 3; s++) duty_prev[s] = 0;

    // reset with idle inputs
    rst_n   = 1'b0;
    err_vld = '0;
    err     = $urandom;
    run     = '0;
    preset  = '0;
    preset_duty = 28'($urandom);
    commit  = '0;
    coef    = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    shift   = 10'($urandom);
    umin    = 14'd64;
    umax    = 14'd8192;
    repeat (3 + $urandom_range(0, 4)) @(negedge clk);
    rst_n = 1'b1;

    next  = 0;
    for (cycle = 0; cycle <= end_cycle + WATCHDOG && failure == ""; cycle++) begin
      @(negedge clk);

      // outputs held in this cycle
      check_rail(0, 0, duty_vld1[0], int'(duty1));
      check_rail(1, 0, duty_vld2[0], int'(duty2[13:0]));
      check_rail(2, 1, duty_vld2[1], int'(duty2[27:14]));
      check_done(0, done1[0], done2[0], 1'b1);
      check_done(1, done2[1], 1'b0, 1'b0);
      if (cycle > end_cycle) break;

      // inputs for this cycle
      err_vld = '0;
      err     = $urandom;
      preset  = '0;
      preset_duty = 28'($urandom);
      for (int r = 0; r < 2; r++) begin
        if (drop[r] && armed[r] && expect_done[r] < cycle) begin
          commit[r] = 1'b0;
          armed[r]  = 1'b0;
          drop[r]   = 1'b0;
        end
        if (!armed[r]) begin
          coef[r*96+:96] = {$urandom, $urandom, $urandom};
          shift[r*5+:5]  = 5'($urandom);
        end
      end
      while (next < ops.size() && ops[next].cycle <= cycle) begin
        rail = ops[next].rail;
        case (ops[next].op)
          OP_SAMPLE: begin
            err_vld[rail]    = 1'b1;
            err[rail*16+:16] = 16'(ops[next].v[0]);
          end
          OP_RUN:  run[rail] = ops[next].v[0][0];
          OP_PRESET: begin
            preset[rail]                = 1'b1;
            preset_duty[rail*14+:14]    = 14'(ops[next].v[0]);
            preset_held[rail]           = ops[next].v[1];
            preset_at[rail]             = ops[next].v[2];
          end
          OP_ARM: begin
            if (armed[rail]) fail($sformatf("case arms rail %0d twice", rail));
            commit[rail]      = 1'b1;
            armed[rail]       = 1'b1;
            drop[rail]        = 1'b0;
            expect_done[rail] = ops[next].v[1];
            coef[rail*96+:96] = pack_bank(ops[next].v[0]);
            shift[rail*5+:5]  = 5'(bank[ops[next].v[0]][6]);
          end
          OP_CLAMP: begin
            umin = 14'(ops[next].v[0]);
            umax = 14'(ops[next].v[1]);
          end
          default: ;
        endcase
        next++;
      end
      run_prev[0] = run[0];
      run_prev[1] = run[1];
    end

    // result
    for (int s = 0; s < 3; s++)
    if (failure == "" && expect_duty[s].size() > 0)
      fail($sformatf("slot %0d: %0d expected updates never came", s, expect_duty[s].size()));
    for (int r = 0; r < 2; r++)
    if (failure == "" && armed[r] && !drop[r]) fail($sformatf("rail %0d: commit never done", r));
    if (failure == "" && checked == 0) fail("no duty update checked");
    for (int r = 0; r < rails_used; r++)
    $display("latency rail %0d: %0d to %0d cycles", r, lat_min[r], lat_max[r]);
    $display("%0d duty updates checked", checked);
    if (failure == "") $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED: %s", test_name, failure);
    $finish;
  end

endmodule
