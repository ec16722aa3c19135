// =============================================================================
// tb_pwrest.sv : power estimator unit testbench
// =============================================================================

`include "bvr_pwrest_chk.sv"

bind bvr_pwrest bvr_pwrest_chk #(.RAILS(RAILS)) u_pwrest_chk (.*);

module tb_pwrest;

  localparam int PERIOD_CYCLES = 320;
  localparam int SAMPLE_SPACING = 160;
  localparam int IRAIL_CYCLE = 20;
  localparam int EVENT_CYCLE = 100;
  localparam int COMMAND_CYCLE = 150;
  localparam int ERR_SPACING = 64;
  localparam int ERR_CYCLE = 5;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int REPORT_LIMIT = 10;
  localparam int SUM_W = 35;
  localparam int DONE_LATENCY = 3;
  localparam int VERDICT_LATENCY = 72;

  localparam int EV_ERR = 1;
  localparam int EV_REJ = 2;
  localparam int EV_NACT = 3;
  localparam int EV_BAND = 4;
  localparam int EV_SHOOT = 5;
  localparam int EV_DT_WR = 6;
  localparam int EV_FLOOR_WR = 7;
  localparam int EV_STATE = 8;
  localparam int EV_VSET = 9;

  localparam int CMD_START = 1;
  localparam int CMD_ABORT = 2;
  localparam int CMD_VAR_LOAD = 3;
  localparam int CMD_ORDER = 4;
  localparam int CMD_FIRST = 8;
  localparam int CMD_TIMED = 16;
  localparam int CMD_CYCLE_SHIFT = 5;

  typedef struct {
    int count;
    int vcyc;
    int vin[2];
    int iin[2];
    int irail[2];
    int ev;
    int arg;
    int cmd;
    int rail;
    int kind;
    int delta;
  } period_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and stimulus
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  // Reset is asynchronous in the design and plain stimulus here
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  always #5 clk = ~clk;

  logic        period = 1'b0;
  logic        vi_vld = 1'b0;
  logic [11:0] vin = '0;
  logic [11:0] iin = '0;
  logic [15:0] win_rej;
  logic [25:0] irail = '0;
  logic        irail_vld = 1'b0;
  logic [ 1:0] err_vld = '0;
  logic [15:0] verr = '0;
  logic [ 3:0] state = '0;
  logic [ 5:0] nactive = '0;
  logic [ 3:0] band = '0;
  logic [ 5:0] shoot = '0;
  logic [ 5:0] dt_wr = '0;
  logic [ 5:0] floor_wr = '0;
  logic        start = 1'b0;
  logic        order = 1'b0;
  logic        first = 1'b0;
  logic        abort = 1'b0;
  logic        group_rail = 1'b0;
  logic        group_type = 1'b0;
  logic [11:0] group_delta = '0;
  logic [19:0] vset = '0;
  logic        rej_pulse = 1'b0;

  logic [ 4:0] cfg_win = '0;
  logic [ 7:0] cfg_settle = '0;
  logic [ 3:0] cfg_shift = '0;
  logic [ 7:0] cfg_k = '0;
  logic [31:0] cfg_var_init = '0;
  logic        cfg_var_load = 1'b0;
  logic [15:0] cfg_rej_limit = '0;
  logic [ 9:0] cfg_load_delta = '0;
  logic [15:0] cfg_err_band = '0;
  logic [15:0] cfg_contrast = '0;
  logic [15:0] cfg_pair_limit = '0;
  logic [ 3:0] cfg_offs_shift = '0;
  logic [ 3:0] cfg_pairs = '0;

  // ---------------------------------------------------------------------------
  // One instance per rail count, the case picks the one that is checked
  // ---------------------------------------------------------------------------
  logic [ 1:0] win_start;
  logic [ 1:0] lead_in;
  logic [ 1:0] group_begin;
  logic [ 1:0] order_out;
  logic [ 1:0] pair_done;
  logic [28:0] pool_sum            [2];
  logic [ 4:0] pool_n              [2];
  logic [ 4:0] groups              [2];
  logic [31:0] contrast            [2];
  logic [ 1:0] apply_b;
  logic [ 1:0] apply_a;
  logic [ 1:0] busy;
  logic [ 1:0] flag;
  logic [ 1:0] win_done;
  logic [ 1:0] win_flag;
  logic [ 1:0] verdict_vld;
  logic [ 1:0] verdict             [2];
  logic [ 1:0] group_flag;
  logic [23:0] dp                  [2];
  logic [23:0] z                   [2];
  logic [45:0] var_out             [2];
  logic [ 1:0] pair_flag;
  logic [45:0] var_d               [2];
  logic [23:0] pair_d              [2];
  logic [63:0] offs                [2];
  logic [31:0] pair_c              [2];
  logic [31:0] pair_o              [2];

  bvr_pwrest #(
      .RAILS(1)
  ) u_one (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bvr_dpwm_period_i       (period),
      .bvr_fe_vi_vld_i         (vi_vld),
      .bvr_fe_vin_i            (vin),
      .bvr_fe_iin_i            (iin),
      .bvr_fe_win_rej_i        (win_rej),
      .bvr_prot_irail_i        (irail[12:0]),
      .bvr_prot_irail_vld_i    (irail_vld),
      .bvr_fe_err_vld_i        (err_vld[0]),
      .bvr_fe_verr_i           (verr[7:0]),
      .bvr_seq_state_i         (state[1:0]),
      .bvr_seq_vset_i          (vset[9:0]),
      .bvr_seq_nactive_i       (nactive[2:0]),
      .bvr_opt_band_i          (band[1:0]),
      .bvr_prot_shoot_i        (shoot),
      .bvr_regs_dt_wr_i        (dt_wr),
      .bvr_regs_floor_wr_i     (floor_wr),
      .bvr_opt_group_start_i   (start),
      .bvr_opt_group_order_i   (order),
      .bvr_opt_group_first_i   (first),
      .bvr_opt_group_rail_i    (group_rail),
      .bvr_opt_group_type_i    (group_type),
      .bvr_opt_group_delta_i   (group_delta),
      .bvr_opt_group_abort_i   (abort),
      .bvr_regs_pe_win_i       (cfg_win),
      .bvr_regs_pe_settle_i    (cfg_settle),
      .bvr_regs_pe_var_shift_i (cfg_shift),
      .bvr_regs_pe_k_i         (cfg_k),
      .bvr_regs_pe_var_init_i  (cfg_var_init),
      .bvr_regs_pe_var_load_i  (cfg_var_load),
      .bvr_regs_pe_rej_limit_i (cfg_rej_limit),
      .bvr_regs_pe_load_delta_i(cfg_load_delta),
      .bvr_regs_pe_contrast_i  (cfg_contrast),
      .bvr_regs_pe_pair_limit_i(cfg_pair_limit),
      .bvr_regs_pe_offs_shift_i(cfg_offs_shift),
      .bvr_regs_opt_pairs_i    (cfg_pairs),
      .bvr_regs_err_band_i     (cfg_err_band[7:0]),
      .bvr_pe_win_start_o      (win_start[0]),
      .bvr_pe_lead_o           (lead_in[0]),
      .bvr_pe_group_begin_o    (group_begin[0]),
      .bvr_pe_order_o          (order_out[0]),
      .bvr_pe_apply_b_o        (apply_b[0]),
      .bvr_pe_apply_a_o        (apply_a[0]),
      .bvr_pe_busy_o           (busy[0]),
      .bvr_pe_flag_o           (flag[0]),
      .bvr_pe_win_done_o       (win_done[0]),
      .bvr_pe_win_flag_o       (win_flag[0]),
      .bvr_pe_verdict_vld_o    (verdict_vld[0]),
      .bvr_pe_verdict_o        (verdict[0]),
      .bvr_pe_group_flag_o     (group_flag[0]),
      .bvr_pe_pair_done_o      (pair_done[0]),
      .bvr_pe_pair_flag_o      (pair_flag[0]),
      .bvr_pe_dp_o             (dp[0]),
      .bvr_pe_z_o              (z[0]),
      .bvr_pe_sum_o            (pool_sum[0]),
      .bvr_pe_pool_n_o         (pool_n[0]),
      .bvr_pe_groups_o         (groups[0]),
      .bvr_pe_contrast_o       (contrast[0]),
      .bvr_pe_var_o            (var_out[0]),
      .bvr_pe_var_d_o          (var_d[0]),
      .bvr_pe_d_o              (pair_d[0]),
      .bvr_pe_offs_o           (offs[0]),
      .bvr_pe_pair_c_o         (pair_c[0]),
      .bvr_pe_pair_o_o         (pair_o[0])
  );

  bvr_pwrest #(
      .RAILS(2)
  ) u_two (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .bvr_dpwm_period_i       (period),
      .bvr_fe_vi_vld_i         (vi_vld),
      .bvr_fe_vin_i            (vin),
      .bvr_fe_iin_i            (iin),
      .bvr_fe_win_rej_i        (win_rej),
      .bvr_prot_irail_i        (irail),
      .bvr_prot_irail_vld_i    (irail_vld),
      .bvr_fe_err_vld_i        (err_vld),
      .bvr_fe_verr_i           (verr),
      .bvr_seq_state_i         (state),
      .bvr_seq_vset_i          (vset),
      .bvr_seq_nactive_i       (nactive),
      .bvr_opt_band_i          (band),
      .bvr_prot_shoot_i        (shoot),
      .bvr_regs_dt_wr_i        (dt_wr),
      .bvr_regs_floor_wr_i     (floor_wr),
      .bvr_opt_group_start_i   (start),
      .bvr_opt_group_order_i   (order),
      .bvr_opt_group_first_i   (first),
      .bvr_opt_group_rail_i    (group_rail),
      .bvr_opt_group_type_i    (group_type),
      .bvr_opt_group_delta_i   (group_delta),
      .bvr_opt_group_abort_i   (abort),
      .bvr_regs_pe_win_i       (cfg_win),
      .bvr_regs_pe_settle_i    (cfg_settle),
      .bvr_regs_pe_var_shift_i (cfg_shift),
      .bvr_regs_pe_k_i         (cfg_k),
      .bvr_regs_pe_var_init_i  (cfg_var_init),
      .bvr_regs_pe_var_load_i  (cfg_var_load),
      .bvr_regs_pe_rej_limit_i (cfg_rej_limit),
      .bvr_regs_pe_load_delta_i(cfg_load_delta),
      .bvr_regs_pe_contrast_i  (cfg_contrast),
      .bvr_regs_pe_pair_limit_i(cfg_pair_limit),
      .bvr_regs_pe_offs_shift_i(cfg_offs_shift),
      .bvr_regs_opt_pairs_i    (cfg_pairs),
      .bvr_regs_err_band_i     (cfg_err_band),
      .bvr_pe_win_start_o      (win_start[1]),
      .bvr_pe_lead_o           (lead_in[1]),
      .bvr_pe_group_begin_o    (group_begin[1]),
      .bvr_pe_order_o          (order_out[1]),
      .bvr_pe_apply_b_o        (apply_b[1]),
      .bvr_pe_apply_a_o        (apply_a[1]),
      .bvr_pe_busy_o           (busy[1]),
      .bvr_pe_flag_o           (flag[1]),
      .bvr_pe_win_done_o       (win_done[1]),
      .bvr_pe_win_flag_o       (win_flag[1]),
      .bvr_pe_verdict_vld_o    (verdict_vld[1]),
      .bvr_pe_verdict_o        (verdict[1]),
      .bvr_pe_group_flag_o     (group_flag[1]),
      .bvr_pe_pair_done_o      (pair_done[1]),
      .bvr_pe_pair_flag_o      (pair_flag[1]),
      .bvr_pe_dp_o             (dp[1]),
      .bvr_pe_z_o              (z[1]),
      .bvr_pe_sum_o            (pool_sum[1]),
      .bvr_pe_pool_n_o         (pool_n[1]),
      .bvr_pe_groups_o         (groups[1]),
      .bvr_pe_contrast_o       (contrast[1]),
      .bvr_pe_var_o            (var_out[1]),
      .bvr_pe_var_d_o          (var_d[1]),
      .bvr_pe_d_o              (pair_d[1]),
      .bvr_pe_offs_o           (offs[1]),
      .bvr_pe_pair_c_o         (pair_c[1]),
      .bvr_pe_pair_o_o         (pair_o[1])
  );

  // ---------------------------------------------------------------------------
  // Window reject count, restarted by the window start as in the front end
  // ---------------------------------------------------------------------------
  int sel = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) win_rej <= '0;
    else if (win_start[sel]) win_rej <= 16'(rej_pulse);
    else if (win_rej != 16'hFFFF) win_rej <= win_rej + 16'(rej_pulse);
  end

  // ---------------------------------------------------------------------------
  // Case file
  // ---------------------------------------------------------------------------
  period_t periods         [$];
  string   expected        [$];
  int      rails;
  string   test_name;
  string   case_dir;
  int      errors = 0;
  int      checked = 0;
  int      cur_period = -1;
  int      cur_cycle = 0;
  bit      running = 1'b0;

  function automatic string chomp(string text);
    int last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\r" || text[last] == " ")) last--;
    return text.substr(0, last);
  endfunction

  task automatic read_case(string path);
    int fd;
    string line;
    string tag;
    int fields;
    int v[16];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST %s FAILED: cannot open %s", test_name, path);
      $finish;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      line = chomp(line);
      if (line.len() == 0) continue;
      fields = $sscanf(line, "%s", tag);
      if (tag == "cfg") begin
        fields = $sscanf(
            line,
            "cfg %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8],
            v[9],
            v[10],
            v[11],
            v[12],
            v[13],
            v[14],
            v[15]
        );
        if (fields != 16) begin
          $display("TEST %s FAILED: bad line '%s'", test_name, line);
          $finish;
        end
        rails = v[0];
        cfg_win = 5'(v[1]);
        cfg_settle = 8'(v[2]);
        cfg_shift = 4'(v[3]);
        cfg_k = 8'(v[4]);
        cfg_var_init = 32'(v[5]);
        cfg_rej_limit = 16'(v[6]);
        cfg_load_delta = 10'(v[7]);
        cfg_err_band = {8'(v[9]), 8'(v[8])};
        vset = {10'(v[11]), 10'(v[10])};
        cfg_contrast = 16'(v[12]);
        cfg_pair_limit = 16'(v[13]);
        cfg_offs_shift = 4'(v[14]);
        cfg_pairs = 4'(v[15]);
      end else if (tag == "init") begin
        fields = $sscanf(line, "init %d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]);
        state   = {2'(v[1]), 2'(v[0])};
        nactive = {3'(v[3]), 3'(v[2])};
        band    = {2'(v[5]), 2'(v[4])};
      end else if (tag == "p") begin
        period_t rec;
        fields = $sscanf(
            line,
            "p %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            v[0],
            v[1],
            v[2],
            v[3],
            v[4],
            v[5],
            v[6],
            v[7],
            v[8],
            v[9],
            v[10],
            v[11],
            v[12],
            v[13]
        );
        if (fields != 14) begin
          $display("TEST %s FAILED: bad line '%s'", test_name, line);
          $finish;
        end
        rec.count    = v[0];
        rec.vcyc     = v[1];
        rec.vin[0]   = v[2];
        rec.iin[0]   = v[3];
        rec.vin[1]   = v[4];
        rec.iin[1]   = v[5];
        rec.irail[0] = v[6];
        rec.irail[1] = v[7];
        rec.ev       = v[8];
        rec.arg      = v[9];
        rec.cmd      = v[10];
        rec.rail     = v[11];
        rec.kind     = v[12];
        rec.delta    = v[13];
        periods.push_back(rec);
      end else if (tag == "x") begin
        expected.push_back(line.substr(2, line.len() - 1));
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Output monitor, every event compared in order with the model
  // ---------------------------------------------------------------------------
  function automatic void check(string seen);
    checked++;
    if (expected.size() == 0) begin
      errors++;
      if (errors <= REPORT_LIMIT) $display("unexpected '%s'", seen);
    end else begin
      string want = expected.pop_front();
      if (want != seen) begin
        errors++;
        if (errors <= REPORT_LIMIT) $display("expected '%s', got '%s'", want, seen);
      end
    end
  endfunction

  // White-box view of the window sums and the full-width contrasts
  function automatic string group_line();
    logic [4*SUM_W-1:0] sums;
    logic signed [36:0] dp_full;
    logic signed [38:0] z_full;
    if (sel == 0) begin
      sums    = u_one.sum_q;
      dp_full = u_one.u_stat.dp_q;
      z_full  = u_one.u_stat.z_q;
    end else begin
      sums    = u_two.sum_q;
      dp_full = u_two.u_stat.dp_q;
      z_full  = u_two.u_stat.z_q;
    end
    return $sformatf(
        "G %0d %0d %0d %0d %0d %0d",
        sums[0+:SUM_W],
        sums[SUM_W+:SUM_W],
        sums[2*SUM_W+:SUM_W],
        sums[3*SUM_W+:SUM_W],
        dp_full,
        z_full
    );
  endfunction

  // Offset coefficients as {rail 1 HL, rail 1 LH, rail 0 HL, rail 0 LH}
  logic signed [15:0] coef[4];

  always_comb begin
    for (int c = 0; c < 4; c++) coef[c] = offs[sel][16*c+:16];
  end

  always @(posedge clk) begin
    if (running && rst_n) begin
      if (group_begin[sel]) check($sformatf("N %0d %0d", cur_period, order_out[sel]));
      if (apply_b[sel]) check($sformatf("B %0d", cur_period));
      if (apply_a[sel]) check($sformatf("A %0d", cur_period));
      if (win_start[sel]) check($sformatf("S %0d", cur_period));
      if (win_done[sel]) begin
        check($sformatf("W %0d %0d", cur_period, win_flag[sel]));
        if (cur_cycle != DONE_LATENCY) begin
          errors++;
          $display("window done at cycle %0d of period %0d", cur_cycle, cur_period);
        end
      end
      if (verdict_vld[sel]) begin
        if (cur_cycle != VERDICT_LATENCY) begin
          errors++;
          $display("verdict at cycle %0d of period %0d", cur_cycle, cur_period);
        end
        check(group_line());
        check($sformatf(
              "V %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
              cur_period,
              verdict[sel],
              group_flag[sel],
              pair_done[sel],
              $signed(
                  dp[sel]
              ),
              $signed(
                  z[sel]
              ),
              var_out[sel],
              $signed(
                  pool_sum[sel]
              ),
              pool_n[sel],
              groups[sel],
              $signed(
                  contrast[sel]
              ),
              pair_flag[sel],
              $signed(
                  pair_c[sel]
              ),
              $signed(
                  pair_o[sel]
              ),
              var_d[sel],
              $signed(
                  pair_d[sel]
              ),
              coef[0],
              coef[1],
              coef[2],
              coef[3]
              ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drive one period
  // ---------------------------------------------------------------------------
  task automatic drive_period(period_t rec);
    int rejects = 0;
    int command_cycle = COMMAND_CYCLE;
    if ((rec.cmd & CMD_TIMED) != 0) command_cycle = rec.cmd >> CMD_CYCLE_SHIFT;
    for (int cyc = 0; cyc < PERIOD_CYCLES; cyc++) begin
      @(negedge clk);
      period       = (cyc == 0);
      vi_vld       = 1'b0;
      irail_vld    = 1'b0;
      err_vld      = '0;
      verr         = '0;
      shoot        = '0;
      dt_wr        = '0;
      floor_wr     = '0;
      start        = 1'b0;
      order        = 1'b0;
      first        = 1'b0;
      abort        = 1'b0;
      group_rail   = 1'b0;
      group_type   = 1'b0;
      group_delta  = '0;
      cfg_var_load = 1'b0;
      rej_pulse    = 1'b0;
      cur_cycle    = cyc;
      if (cyc == 0) cur_period++;

      for (int n = 0; n < 2; n++) begin
        if (cyc == rec.vcyc + n * SAMPLE_SPACING) begin
          vi_vld = 1'b1;
          vin    = 12'(rec.vin[n]);
          iin    = 12'(rec.iin[n]);
        end
      end
      if (cyc == IRAIL_CYCLE) begin
        irail_vld = 1'b1;
        irail     = {13'(rec.irail[1]), 13'(rec.irail[0])};
      end
      if (cyc % ERR_SPACING == ERR_CYCLE) err_vld = 2'b11;

      if (cyc == EVENT_CYCLE) begin
        case (rec.ev)
          EV_ERR: begin
            err_vld[rec.arg>>8] = 1'b1;
            verr[8*(rec.arg>>8)+:8] = 8'(rec.arg);
          end
          EV_REJ:      rejects = rec.arg;
          EV_NACT:     nactive[3*(rec.arg>>3)+:3] = 3'(rec.arg);
          EV_BAND:     band[2*(rec.arg>>2)+:2] = 2'(rec.arg);
          EV_SHOOT:    shoot[rec.arg] = 1'b1;
          EV_DT_WR:    dt_wr[rec.arg] = 1'b1;
          EV_FLOOR_WR: floor_wr[rec.arg] = 1'b1;
          EV_STATE:    state[2*(rec.arg>>2)+:2] = 2'(rec.arg);
          EV_VSET:     vset[10*(rec.arg>>10)+:10] = 10'(rec.arg);
          default:     ;
        endcase
      end
      if (rejects > 0 && cyc >= EVENT_CYCLE) begin
        rej_pulse = 1'b1;
        rejects--;
      end

      if (cyc == command_cycle) begin
        start        = ((rec.cmd & 3) == CMD_START);
        order        = (rec.cmd & CMD_ORDER) != 0;
        first        = (rec.cmd & CMD_FIRST) != 0;
        abort        = ((rec.cmd & 3) == CMD_ABORT);
        cfg_var_load = ((rec.cmd & 3) == CMD_VAR_LOAD);
        group_rail   = rec.rail[0];
        group_type   = rec.kind[0];
        group_delta  = 12'(rec.delta);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pwrest_const";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = "dv/tests/cases";
    void'($urandom(seed));
    read_case({case_dir, "/", test_name, ".txt"});
    if (periods.size() == 0 || expected.size() == 0) begin
      $display("TEST %s FAILED: empty case", test_name);
      $finish;
    end
    sel = (rails == 2) ? 1 : 0;

    // Reset with the rail inputs already at their starting values
    repeat (4 + $urandom_range(0, 7)) @(negedge clk);
    rst_n = 1'b1;
    repeat (3 + $urandom_range(0, 40)) @(negedge clk);
    running = 1'b1;

    foreach (periods[i]) begin
      for (int n = 0; n < periods[i].count; n++) drive_period(periods[i]);
    end
    repeat (4) @(negedge clk);

    if (expected.size() != 0) begin
      errors++;
      $display("%0d expected events never seen, first '%s'", expected.size(), expected[0]);
    end
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED: %0d mismatches in %0d events", test_name, errors, checked);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST %s FAILED: watchdog", test_name);
    $finish;
  end

endmodule
