// =============================================================================
// bvr_load.sv : per-rail load current source
// =============================================================================

module bvr_load #(
    parameter int RAILS = 1
) ();

  localparam real CYCLES_PER_US = 320.0;

  real    amps       [RAILS];
  real    ramp_to    [RAILS];
  real    ramp_step  [RAILS];
  bit     toggle_on  [RAILS];
  real    toggle_low [RAILS];
  real    toggle_high[RAILS];
  longint toggle_half[RAILS];
  longint toggle_left[RAILS];
  real    collapse_v [RAILS];

  initial begin
    for (int r = 0; r < RAILS; r++) begin
      amps[r]       = 0.0;
      ramp_to[r]    = 0.0;
      ramp_step[r]  = 0.0;
      toggle_on[r]  = 1'b0;
      collapse_v[r] = 0.0;
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  task automatic set(int rail, real value);
    toggle_on[rail] = 1'b0;
    amps[rail]      = value;
    ramp_to[rail]   = value;
    ramp_step[rail] = 0.0;
  endtask

  task automatic ramp(int rail, real value, real us);
    real cycles;
    toggle_on[rail] = 1'b0;
    cycles          = us * CYCLES_PER_US;
    if (cycles < 1.0) begin
      set(rail, value);
      return;
    end
    ramp_to[rail]   = value;
    ramp_step[rail] = (value - amps[rail]) / cycles;
  endtask

  task automatic toggle(int rail, real low, real high, real half_period_us);
    toggle_on[rail]   = 1'b1;
    toggle_low[rail]  = low;
    toggle_high[rail] = high;
    toggle_half[rail] = longint'(half_period_us * CYCLES_PER_US);
    if (toggle_half[rail] < 1) toggle_half[rail] = 1;
    toggle_left[rail] = toggle_half[rail];
    amps[rail]        = high;
    ramp_step[rail]   = 0.0;
  endtask

  // Current drawn at the present output voltage. With collapse_v set, the
  // load falls linearly to zero below it, because a constant current would
  // pull an unpowered output below ground.
  function automatic real drawn(int rail, real vout);
    if (collapse_v[rail] <= 0.0 || vout >= collapse_v[rail]) return amps[rail];
    if (vout <= 0.0) return 0.0;
    return amps[rail] * vout / collapse_v[rail];
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle update
  // ---------------------------------------------------------------------------
  task automatic step();
    for (int r = 0; r < RAILS; r++) begin
      if (toggle_on[r]) begin
        toggle_left[r]--;
        if (toggle_left[r] == 0) begin
          toggle_left[r] = toggle_half[r];
          amps[r]        = (amps[r] == toggle_high[r]) ? toggle_low[r] : toggle_high[r];
        end
      end else if (ramp_step[r] != 0.0) begin
        amps[r] += ramp_step[r];
        if ((ramp_step[r] > 0.0 && amps[r] >= ramp_to[r]) ||
            (ramp_step[r] < 0.0 && amps[r] <= ramp_to[r])) begin
          amps[r]      = ramp_to[r];
          ramp_step[r] = 0.0;
        end
      end
    end
  endtask

endmodule
