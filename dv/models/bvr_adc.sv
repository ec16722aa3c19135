// =============================================================================
// bvr_adc.sv : converter model with latency, noise and faults
// =============================================================================

module bvr_adc #(
    parameter int CHANNELS    = 1,
    parameter int WIDTH       = 8,
    parameter bit SIGNED_CODE = 1,
    parameter int LATENCY     = 16
) (
    input  logic [CHANNELS-1:0]       req,
    output logic [CHANNELS-1:0]       vld,
    output logic [CHANNELS*WIDTH-1:0] data
);

  localparam int  DEPTH    = 8;
  localparam int  CODE_MAX = SIGNED_CODE ? (1 << (WIDTH - 1)) - 1 : (1 << WIDTH) - 1;
  localparam int  CODE_MIN = SIGNED_CODE ? -(1 << (WIDTH - 1)) : 0;
  localparam real TWO_PI   = 6.283185307179586;

  // ---------------------------------------------------------------------------
  // Knobs, per channel
  // ---------------------------------------------------------------------------
  int  latency     [CHANNELS];
  real noise_lsb   [CHANNELS];
  real outlier_rate[CHANNELS];
  real gain        [CHANNELS];
  real offset_lsb  [CHANNELS];
  bit  stuck_en    [CHANNELS];
  int  stuck_code  [CHANNELS];
  bit  no_answer   [CHANNELS];
  int  force_left  [CHANNELS];
  int  force_value [CHANNELS];

  // ---------------------------------------------------------------------------
  // Conversions in flight and statistics
  // ---------------------------------------------------------------------------
  longint due     [CHANNELS][DEPTH];
  int     code_q  [CHANNELS][DEPTH];
  int     head    [CHANNELS];
  int     count   [CHANNELS];
  longint requests[CHANNELS];
  longint answers [CHANNELS];
  longint dropped [CHANNELS];
  longint last_req[CHANNELS];
  int     last_code[CHANNELS];

  bit [63:0] rng_state;

  task automatic init(int seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(unsigned'(seed));
    for (int c = 0; c < CHANNELS; c++) begin
      latency[c]      = LATENCY;
      noise_lsb[c]    = 0.0;
      outlier_rate[c] = 0.0;
      gain[c]         = 1.0;
      offset_lsb[c]   = 0.0;
      stuck_en[c]     = 1'b0;
      stuck_code[c]   = 0;
      no_answer[c]    = 1'b0;
      force_left[c]   = 0;
      force_value[c]  = 0;
      head[c]         = 0;
      count[c]        = 0;
      requests[c]     = 0;
      answers[c]      = 0;
      dropped[c]      = 0;
      last_req[c]     = -1;
      last_code[c]    = 0;
    end
    vld  = '0;
    data = '0;
  endtask

  // The next count conversions of a channel return code.
  task automatic force_code(int channel, int code, int conversions = 1);
    force_value[channel] = code;
    force_left[channel]  = conversions;
  endtask

  // Hold every later conversion of a channel at its last answered code, or
  // release it.
  task automatic freeze(int channel, bit on = 1'b1);
    stuck_code[channel] = last_code[channel];
    stuck_en[channel]   = on;
  endtask

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  function automatic real uniform();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (real'(rng_state[63:11]) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(TWO_PI * uniform());
  endfunction

  // ---------------------------------------------------------------------------
  // Conversion
  // ---------------------------------------------------------------------------
  function automatic int convert(int c, real value_lsb);
    real x;
    int  code;
    if (force_left[c] > 0) begin
      force_left[c]--;
      return force_value[c];
    end
    if (stuck_en[c]) return stuck_code[c];
    if (outlier_rate[c] > 0.0 && uniform() < outlier_rate[c]) begin
      if (SIGNED_CODE && uniform() < 0.5) return CODE_MIN;
      return CODE_MAX;
    end
    x = value_lsb * gain[c] + offset_lsb[c];
    if (noise_lsb[c] > 0.0) x += noise_lsb[c] * gaussian();
    if (x >= real'(CODE_MAX)) return CODE_MAX;
    if (x <= real'(CODE_MIN)) return CODE_MIN;
    code = int'($floor(x + 0.5));
    return code;
  endfunction

  task automatic step(longint cycle, real value_lsb[CHANNELS]);
    int slot;
    for (int c = 0; c < CHANNELS; c++) begin
      vld[c] = 1'b0;

      // Answer
      if (count[c] > 0 && due[c][head[c]] <= cycle) begin
        vld[c]                 = 1'b1;
        data[c*WIDTH+:WIDTH]   = WIDTH'(code_q[c][head[c]]);
        last_code[c]           = code_q[c][head[c]];
        head[c]                = (head[c] + 1) % DEPTH;
        count[c]--;
        answers[c]++;
      end

      // Request
      if (req[c]) begin
        requests[c]++;
        last_req[c] = cycle;
        if (no_answer[c] || count[c] == DEPTH) begin
          dropped[c]++;
        end else begin
          slot            = (head[c] + count[c]) % DEPTH;
          due[c][slot]    = cycle + longint'(latency[c]);
          code_q[c][slot] = convert(c, value_lsb[c]);
          count[c]++;
        end
      end
    end
  endtask

endmodule
