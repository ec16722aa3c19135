// =============================================================================
// bvr_plant.sv : switched six-phase buck power stage and filters
// =============================================================================

module bvr_plant #(
    parameter int RAILS = 1
) (
    input  logic [5:0]  gate_hs,
    input  logic [5:0]  gate_ls,
    input  logic [29:0] fine_hs,
    input  logic [29:0] fine_ls,
    output logic [5:0]  shoot_o
);

  // ---------------------------------------------------------------------------
  // Power stage constants
  // ---------------------------------------------------------------------------
  localparam int  PHASES       = 6;
  localparam int  TICKS        = 32;
  localparam real T_CLK        = 3.125e-9;
  localparam real T_TICK       = T_CLK / 32.0;
  localparam real F_SW         = 1.0e6;
  localparam real L_PHASE      = 150.0e-9;
  localparam real R_DCR        = 0.5e-3;
  localparam real C_OUT        = 1.5e-3;
  localparam real R_ESR        = 0.1e-3;
  localparam real V_BUS        = 5.0;
  localparam real R_SOURCE     = 2.0e-3;
  localparam real V_DIODE      = 0.7;
  localparam real Q_SWITCH     = 8.0e-9;
  localparam real T_TR_MIN     = 0.5e-9;
  localparam real T_TR_MAX     = 6.0e-9;
  localparam real T_SHOOT      = 1.2e-9;
  localparam real SHOOT_SPREAD = 0.2;
  localparam real E_SHOOT      = 1.0e-6;
  localparam int  SHOOT_PULSE  = 4;
  localparam real F_SENSE      = 20.0e3;
  localparam real F_BUS        = 50.0e3;
  localparam real TWO_PI       = 6.283185307179586;
  localparam int  BLOCK_CYCLES = 320;
  localparam int  DT_GRID_MIN  = 10;
  localparam int  DT_GRID_MAX  = 205;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  real    vout     [RAILS];
  real    vcap     [RAILS];
  real    il       [PHASES];
  real    vin;
  real    iin;
  real    pin;
  real    iin_cycle;
  real    vin_sense;
  real    iin_sense;
  real    iin_bus;
  real    ein;
  real    ripple_amp;
  real    ripple_hz;
  real    t_shoot  [PHASES];
  int     rail_of  [PHASES];

  bit     hs_on    [PHASES];
  bit     ls_on    [PHASES];
  longint hs_off_at[PHASES];
  longint ls_off_at[PHASES];
  longint ls_off_tick [PHASES];
  longint ls_off_count[PHASES];
  int     dt_lh_seen[PHASES];
  int     dt_hl_seen[PHASES];
  real    il_lh_seen[PHASES];
  real    il_hl_seen[PHASES];
  int     shoot_left[PHASES];
  longint shoot_events[PHASES];
  real    e_loss_total;
  longint hs_on_at    [PHASES];
  int     hs_width    [PHASES];
  longint hs_pulses   [PHASES];
  real    il_sum      [PHASES];
  real    il_avg      [PHASES];

  real    block_charge;
  real    block_energy;
  int     block_cycles;

  real    alpha_sense;
  real    alpha_bus;

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------
  task automatic init(int seed);
    bit [63:0] state;
    real       u;

    state       = 64'hD1B5_4A32_D192_ED03 ^ 64'(unsigned'(seed));
    alpha_sense = 1.0 - $exp(-TWO_PI * F_SENSE * T_CLK);
    alpha_bus   = 1.0 - $exp(-TWO_PI * F_BUS * T_CLK);
    ripple_amp  = 0.0;
    ripple_hz   = 0.0;

    for (int r = 0; r < RAILS; r++) begin
      vout[r] = 0.0;
      vcap[r] = 0.0;
    end

    // Shoot-through threshold per part, uniform over +-20 %
    for (int p = 0; p < PHASES; p++) begin
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      u               = real'(state[63:11]) / 9007199254740992.0;
      t_shoot[p]      = T_SHOOT * (1.0 + SHOOT_SPREAD * (2.0 * u - 1.0));
      rail_of[p]      = (RAILS == 2 && p >= 4) ? 1 : 0;
      il[p]           = 0.0;
      hs_on[p]        = 1'b0;
      ls_on[p]        = 1'b0;
      hs_off_at[p]    = -64'sd1000000;
      ls_off_at[p]    = -64'sd1000000;
      ls_off_tick[p]  = -1;
      ls_off_count[p] = 0;
      dt_lh_seen[p]   = -1;
      dt_hl_seen[p]   = -1;
      il_lh_seen[p]   = 0.0;
      il_hl_seen[p]   = 0.0;
      shoot_left[p]   = 0;
      shoot_events[p] = 0;
      hs_on_at[p]     = 0;
      hs_width[p]     = 0;
      hs_pulses[p]    = 0;
      il_sum[p]       = 0.0;
      il_avg[p]       = 0.0;
    end

    vin          = V_BUS;
    iin          = 0.0;
    pin          = 0.0;
    iin_cycle    = 0.0;
    iin_bus      = 0.0;
    vin_sense    = V_BUS;
    iin_sense    = 0.0;
    ein          = 0.0;
    e_loss_total = 0.0;
    block_charge = 0.0;
    block_energy = 0.0;
    block_cycles = 0;
    shoot_o      = '0;
  endtask

  // Output capacitor charge, for starts into a charged output
  task automatic precharge(int rail, real volts);
    vcap[rail] = volts;
    vout[rail] = volts;
  endtask

  task automatic set_ripple(real amplitude, real hz);
    ripple_amp = amplitude;
    ripple_hz  = hz;
  endtask

  // ---------------------------------------------------------------------------
  // Loss model
  // ---------------------------------------------------------------------------
  // Energy of one turn-on edge (J), excluding body-diode conduction, which the
  // switch-node model carries. A low-to-high edge is natural (zero-voltage)
  // for negative current, a high-to-low edge for positive current.
  function automatic real edge_loss(bit low_to_high, real dt_s, real amps, real volts,
                                    real t_threshold);
    real e_full;
    real t_tr;
    real loss;

    e_full = 0.5 * Q_SWITCH * volts;
    loss   = 0.0;
    if (dt_s < t_threshold) loss += E_SHOOT;

    if (low_to_high ? (amps < 0.0) : (amps > 0.0)) begin
      t_tr = (amps == 0.0) ? T_TR_MAX : Q_SWITCH / ((amps < 0.0) ? -amps : amps);
      if (t_tr < T_TR_MIN) t_tr = T_TR_MIN;
      if (t_tr > T_TR_MAX) t_tr = T_TR_MAX;
      if (dt_s < t_tr) loss += e_full * (1.0 - ((dt_s > 0.0) ? dt_s : 0.0) / t_tr);
    end else begin
      loss += e_full;
    end
    return loss;
  endfunction

  function automatic real diode_loss(real dt_s, real amps);
    return V_DIODE * ((amps < 0.0) ? -amps : amps) * ((dt_s > 0.0) ? dt_s : 0.0);
  endfunction

  // Dead-time dependent input power of one phase (W) in steady state at the
  // given average phase current, from the peak and valley currents.
  function automatic real phase_dt_power(int phase, int dt_lh, int dt_hl, real amps, real volts,
                                         real vo);
    real duty;
    real ripple;
    real valley;
    real peak;
    real energy;

    duty   = (volts > 0.0) ? vo / volts : 0.0;
    ripple = (volts - vo) * duty / (F_SW * L_PHASE);
    valley = amps - 0.5 * ripple;
    peak   = amps + 0.5 * ripple;
    energy = edge_loss(1'b1, dt_lh * T_TICK, valley, volts, t_shoot[phase]) +
             edge_loss(1'b0, dt_hl * T_TICK, peak, volts, t_shoot[phase]) +
             diode_loss(dt_lh * T_TICK, valley) + diode_loss(dt_hl * T_TICK, peak);
    return energy * F_SW;
  endfunction

  // Dead-time loss of a rail (W) at the dead times last seen at the gates
  function automatic real dt_loss_seen(int rail, real rail_amps, int nactive);
    real loss;
    real amps;
    loss = 0.0;
    amps = rail_amps / real'(nactive);
    for (int p = 0; p < PHASES; p++) begin
      if (rail_of[p] != rail || dt_lh_seen[p] < 0) continue;
      loss += phase_dt_power(p, dt_lh_seen[p], dt_hl_seen[p], amps, vin, vout[rail]);
    end
    return loss;
  endfunction

  // Lowest dead-time loss of a rail (W) over the grid, each edge on its own
  function automatic real dt_loss_min(int rail, real rail_amps, int nactive);
    real best_loss;
    real best_lh;
    real best_hl;
    real loss;
    real amps;

    best_loss = 0.0;
    amps      = rail_amps / real'(nactive);
    for (int p = 0; p < PHASES; p++) begin
      if (rail_of[p] != rail || dt_lh_seen[p] < 0) continue;
      best_lh = 1.0e9;
      best_hl = 1.0e9;
      for (int dt = DT_GRID_MIN; dt <= DT_GRID_MAX; dt++) begin
        loss = phase_dt_power(p, dt, DT_GRID_MAX, amps, vin, vout[rail]);
        if (loss < best_lh) best_lh = loss;
        loss = phase_dt_power(p, DT_GRID_MAX, dt, amps, vin, vout[rail]);
        if (loss < best_hl) best_hl = loss;
      end
      best_loss += best_lh + best_hl - phase_dt_power(p, DT_GRID_MAX, DT_GRID_MAX, amps, vin,
                                                      vout[rail]);
    end
    return best_loss;
  endfunction

  // Best dead time of one edge over the grid (ticks)
  function automatic int dt_best(int phase, bit high_to_low, real rail_amps, int nactive);
    real best;
    real loss;
    int  at;
    real amps;
    amps = rail_amps / real'(nactive);
    best = 1.0e9;
    at   = DT_GRID_MAX;
    for (int dt = DT_GRID_MIN; dt <= DT_GRID_MAX; dt++) begin
      loss = high_to_low ? phase_dt_power(phase, DT_GRID_MAX, dt, amps, vin, vout[rail_of[phase]]) :
                           phase_dt_power(phase, dt, DT_GRID_MAX, amps, vin, vout[rail_of[phase]]);
      if (loss < best) begin
        best = loss;
        at   = dt;
      end
    end
    return at;
  endfunction

  // Lowest input power over the dead-time grid for a rail, taken from the
  // present input power minus the dead-time loss at the dead times last seen.
  function automatic real pin_min_grid(int rail, real rail_amps, int nactive);
    return pin - dt_loss_seen(rail, rail_amps, nactive) + dt_loss_min(rail, rail_amps, nactive);
  endfunction

  // ---------------------------------------------------------------------------
  // Switch node
  // ---------------------------------------------------------------------------
  // Integrate one phase over a sub-interval with fixed gate levels. The input
  // charge and the charge handed to the output are accumulated.
  task automatic integrate(int p, real dt_s, real vo, inout real q_in, inout real q_out);
    real vsw;
    real i_new;
    bit  diode;

    diode = 1'b0;
    if (hs_on[p] && ls_on[p]) vsw = vo + il[p] * R_DCR;
    else if (hs_on[p]) vsw = vin;
    else if (ls_on[p]) vsw = 0.0;
    else if (il[p] > 0.0) begin
      vsw   = -V_DIODE;
      diode = 1'b1;
    end else if (il[p] < 0.0) begin
      vsw   = vin + V_DIODE;
      diode = 1'b1;
    end else vsw = vo;

    i_new = il[p] + (vsw - vo - il[p] * R_DCR) / L_PHASE * dt_s;

    // Diode stops at zero current, the node then floats
    if (diode && ((il[p] > 0.0) != (i_new > 0.0))) i_new = 0.0;

    if (hs_on[p] || (!ls_on[p] && il[p] < 0.0)) q_in += 0.5 * (il[p] + i_new) * dt_s;
    q_out += 0.5 * (il[p] + i_new) * dt_s;
    il[p] = i_new;
  endtask

  // Apply one gate edge at an absolute tick and account its loss.
  task automatic gate_edge(int p, bit high_side, bit level, longint tick, inout real e_loss);
    longint dt;
    bit     overlap;
    real    loss;

    if (high_side) hs_on[p] = level;
    else ls_on[p] = level;

    if (!level) begin
      if (high_side) begin
        hs_off_at[p] = tick;
        hs_width[p]  = int'(tick - hs_on_at[p]);
        hs_pulses[p]++;
      end else begin
        ls_off_at[p]    = tick;
        ls_off_tick[p]  = tick;
        ls_off_count[p] = ls_off_count[p] + 1;
      end
      return;
    end

    overlap = hs_on[p] && ls_on[p];
    dt      = high_side ? tick - ls_off_at[p] : tick - hs_off_at[p];
    if (overlap) dt = -1;
    if (dt > 64'sd100000) dt = 64'sd100000;

    if (high_side) begin
      hs_on_at[p]   = tick;
      dt_lh_seen[p] = int'(dt);
      il_lh_seen[p] = il[p];
    end else begin
      dt_hl_seen[p] = int'(dt);
      il_hl_seen[p] = il[p];
    end

    loss = edge_loss(high_side, real'(dt) * T_TICK, il[p], vin, t_shoot[p]);
    e_loss += loss;
    if (overlap || real'(dt) * T_TICK < t_shoot[p]) begin
      shoot_left[p] = SHOOT_PULSE;
      shoot_events[p]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle evaluation
  // ---------------------------------------------------------------------------
  // Gate levels and fine codes are those registered at the clock edge that
  // opens this cycle. The delay line moves a changed gate by its fine code.
  task automatic step(longint cycle, real load_amps[RAILS]);
    real    q_in;
    real    e_loss;
    real    q_out    [RAILS];
    real    vo       [RAILS];
    int     at_hs;
    int     at_ls;
    bit     hs_change;
    bit     ls_change;
    int     first_at;
    int     second_at;
    bit     first_hs;
    longint base;
    real    icap;
    real    t_now;

    base   = cycle * TICKS;
    t_now  = real'(cycle) * T_CLK;
    q_in   = 0.0;
    e_loss = 0.0;

    // Bus
    vin = V_BUS - R_SOURCE * iin_bus;
    if (ripple_amp != 0.0) vin += ripple_amp * $sin(TWO_PI * ripple_hz * t_now);

    for (int r = 0; r < RAILS; r++) begin
      q_out[r] = 0.0;
      vo[r]    = vout[r];
    end

    // Phases
    for (int p = 0; p < PHASES; p++) begin
      hs_change = (gate_hs[p] != hs_on[p]);
      ls_change = (gate_ls[p] != ls_on[p]);
      at_hs     = int'(fine_hs[p*5+:5]);
      at_ls     = int'(fine_ls[p*5+:5]);

      if (!hs_change && !ls_change) begin
        integrate(p, T_CLK, vo[rail_of[p]], q_in, q_out[rail_of[p]]);
      end else if (hs_change && ls_change) begin
        // Turn-off first when both land on one tick
        first_hs  = (at_hs < at_ls) || (at_hs == at_ls && !gate_hs[p]);
        first_at  = first_hs ? at_hs : at_ls;
        second_at = first_hs ? at_ls : at_hs;
        integrate(p, first_at * T_TICK, vo[rail_of[p]], q_in, q_out[rail_of[p]]);
        gate_edge(p, first_hs, first_hs ? gate_hs[p] : gate_ls[p], base + longint'(first_at), e_loss);
        integrate(p, (second_at - first_at) * T_TICK, vo[rail_of[p]], q_in, q_out[rail_of[p]]);
        gate_edge(p, !first_hs, first_hs ? gate_ls[p] : gate_hs[p], base + longint'(second_at), e_loss);
        integrate(p, (TICKS - second_at) * T_TICK, vo[rail_of[p]], q_in, q_out[rail_of[p]]);
      end else begin
        first_at = hs_change ? at_hs : at_ls;
        integrate(p, first_at * T_TICK, vo[rail_of[p]], q_in, q_out[rail_of[p]]);
        gate_edge(p, hs_change, hs_change ? gate_hs[p] : gate_ls[p], base + longint'(first_at), e_loss);
        integrate(p, (TICKS - first_at) * T_TICK, vo[rail_of[p]], q_in, q_out[rail_of[p]]);
      end

      il_sum[p] += il[p];

      if (shoot_left[p] > 0) begin
        shoot_o[p] = 1'b1;
        shoot_left[p]--;
      end else shoot_o[p] = 1'b0;
    end

    // Output capacitors
    for (int r = 0; r < RAILS; r++) begin
      icap    = q_out[r] / T_CLK - load_amps[r];
      vcap[r] += icap * T_CLK / C_OUT;
      vout[r] = vcap[r] + R_ESR * icap;
    end

    // Input current, power and sensors
    iin_cycle    = (q_in + e_loss / vin) / T_CLK;
    ein         += vin * q_in + e_loss;
    e_loss_total += e_loss;
    iin_bus     += alpha_bus * (iin_cycle - iin_bus);
    vin_sense   += alpha_sense * (vin - vin_sense);
    iin_sense   += alpha_sense * (iin_cycle - iin_sense);

    block_charge += q_in + e_loss / vin;
    block_energy += vin * q_in + e_loss;
    block_cycles++;
    if (block_cycles == BLOCK_CYCLES) begin
      iin          = block_charge / (BLOCK_CYCLES * T_CLK);
      pin          = block_energy / (BLOCK_CYCLES * T_CLK);
      block_charge = 0.0;
      block_energy = 0.0;
      block_cycles = 0;
      for (int p = 0; p < PHASES; p++) begin
        il_avg[p] = il_sum[p] / BLOCK_CYCLES;
        il_sum[p] = 0.0;
      end
    end
  endtask

endmodule
