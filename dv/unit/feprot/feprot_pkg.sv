// =============================================================================
// feprot_pkg.sv : reference model of one ADC channel
// =============================================================================

package feprot_pkg;

  typedef struct {
    int due;
    int value;
    bit rej;
    bit stale;
    bit tag;
  } sample_t;

  typedef struct {
    int due;
    int code;
    bit tag;
  } raw_t;

  function automatic int median3(int a, int b, int c);
    int lo;
    int hi;
    lo = (a < b) ? a : b;
    hi = (a < b) ? b : a;
    if (c <= lo) return lo;
    if (c >= hi) return hi;
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel model, one call per cycle with the port activity of that cycle
  // ---------------------------------------------------------------------------
  class chan_model;
    int width;
    bit is_signed;
    int run_max;

    // Configuration
    int min_code;
    int max_code;
    bit median_on;
    int stuck;
    int stale;

    // Conversion and history
    bit busy;
    int req_cycle;
    bit tag;
    bit seen;
    int last;
    int run;
    int history[$];
    int held;

    sample_t out_q[$];
    raw_t raw_q[$];

    function new(int width, bit is_signed, int run_max);
      this.width = width;
      this.is_signed = is_signed;
      this.run_max = run_max;
    endfunction

    function int decode(logic [31:0] code);
      logic [31:0] masked;
      masked = code & ((32'd1 << width) - 1);
      if (is_signed && masked[width-1]) return int'(masked) - (1 << width);
      return int'(masked);
    endfunction

    function void step(int cycle, bit req, bit tag_in, bit vld, int code);
      sample_t sample;
      raw_t raw;
      bit answered;
      bit timed_out;
      bit accept;

      answered  = busy && vld;
      timed_out = busy && !vld && (req || cycle - req_cycle >= stale);

      if (answered || timed_out) begin
        sample.due    = cycle + 2;
        sample.tag    = tag;
        sample.stale  = timed_out;
        accept        = 0;
        if (answered) begin
          raw.due  = cycle + 1;
          raw.code = code;
          raw.tag  = tag;
          raw_q.push_back(raw);

          if (seen && code == last) run = (run < run_max) ? run + 1 : run;
          else run = 1;
          seen   = 1;
          last   = code;

          accept = !(stuck != 0 && run >= stuck) && code >= min_code && code <= max_code;
          if (accept) begin
            if (median_on && history.size() == 2) held = median3(code, history[0], history[1]);
            else held = code;
            history.push_front(code);
            if (history.size() > 2) void'(history.pop_back());
          end
        end
        sample.rej   = !accept;
        sample.value = held;
        out_q.push_back(sample);
        busy = 0;
      end

      if (req) begin
        busy      = 1;
        req_cycle = cycle;
        tag       = tag_in;
      end
    endfunction
  endclass

endpackage
