// Congestion control reference model

package cc_ref_pkg;

  localparam longint ALPHA_ONE = 65535;
  localparam longint BYTES_MAX = 64'hFFFF_FFFF;
  localparam longint DEFICIT_MAX = (1 << 24) - 1;
  localparam int WAIT_MAX = 65535;

  typedef struct {
    bit sent;
    int last;
    bit active;
    bit seen;
    longint rc0;
    longint rt0;
    longint alpha;
    int t_cut;
    longint bytes;
    longint tokens;
    int t_q;
  } cc_state_t;

  typedef struct {
    bit rp_en;
    bit np_en;
    int interval;
    longint line;
    longint min_rate;
    int gain;
    int alpha_log;
    int period_log;
    int byte_log;
    longint ai;
    longint hai;
    int fast;
    longint bucket;
  } cc_cfg_t;

  function automatic logic [511:0] cfg_words(cc_cfg_t c);
    logic [511:0] w;
    w = '0;
    w[0*32+:32] = {30'd0, c.np_en, c.rp_en};
    w[1*32+:32] = 32'(c.interval);
    w[2*32+:32] = 32'(c.line);
    w[3*32+:32] = 32'(c.min_rate);
    w[4*32+:32] = 32'(c.gain);
    w[5*32+:32] = 32'(c.alpha_log);
    w[6*32+:32] = 32'(c.period_log);
    w[7*32+:32] = 32'(c.byte_log);
    w[8*32+:32] = 32'(c.ai);
    w[9*32+:32] = 32'(c.hai);
    w[10*32+:32] = 32'(c.fast);
    w[11*32+:32] = 32'(c.bucket);
    return w;
  endfunction

  // slice layout as documented
  function automatic logic [191:0] encode(cc_state_t s);
    logic [191:0] v;
    logic [ 24:0] tokens;
    tokens = 25'(s.tokens);
    v = '0;
    v[0] = s.sent;
    v[1+:16] = 16'(s.last);
    v[17] = s.active;
    v[18] = s.seen;
    v[19+:24] = 24'(s.rc0);
    v[43+:24] = 24'(s.rt0);
    v[67+:16] = 16'(s.alpha);
    v[83+:16] = 16'(s.t_cut);
    v[99+:32] = 32'(s.bytes);
    v[131+:25] = tokens;
    v[156+:16] = 16'(s.t_q);
    return v;
  endfunction

  function automatic cc_state_t decode(logic [191:0] v);
    cc_state_t s;
    s.sent = v[0];
    s.last = int'(v[1+:16]);
    s.active = v[17];
    s.seen = v[18];
    s.rc0 = longint'(v[19+:24]);
    s.rt0 = longint'(v[43+:24]);
    s.alpha = longint'(v[67+:16]);
    s.t_cut = int'(v[83+:16]);
    s.bytes = longint'(v[99+:32]);
    s.tokens = longint'(v[131+:25]);
    if (v[155]) s.tokens = s.tokens - (longint'(1) << 25);
    s.t_q = int'(v[156+:16]);
    return s;
  endfunction

  function automatic longint min64(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max64(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // rate and alpha at tick t, from the state at the last cut
  function automatic void derive(input cc_cfg_t c, input cc_state_t s, input int t,
                                 input longint bytes_now, output longint rate,
                                 output longint alpha);
    longint elapsed;
    longint halves;
    longint timer_steps;
    longint byte_steps;
    longint steps;
    longint past;
    longint both;
    longint target;
    longint gap;
    elapsed = longint'((t - s.t_cut) & 16'hFFFF);
    halves = min64(elapsed >> c.alpha_log, 16);
    alpha = s.seen ? (s.alpha >> halves) : ALPHA_ONE;
    timer_steps = min64(elapsed >> c.period_log, 255);
    byte_steps = min64(bytes_now >> c.byte_log, 255);
    steps = timer_steps + byte_steps;
    past = max64(steps - c.fast, 0);
    both = max64(min64(timer_steps, byte_steps) - c.fast, 0);
    target = s.rt0 + c.ai * past + c.hai * both;
    gap = (s.rt0 - s.rc0) >> min64(steps, 31);
    rate = s.active ? min64(target - gap, c.line) : c.line;
  endfunction

  // notification point: CNP for a CE mark unless one went out within the interval
  function automatic bit ce_send(input cc_cfg_t c, inout cc_state_t s, input int state,
                                 input int tick);
    int since;
    bit ok;
    ok = (state >= 2) && (state <= 5);
    since = (tick - s.last) & 16'hFFFF;
    if (ok && (!s.sent || since >= c.interval)) begin
      s.sent = 1'b1;
      s.last = tick & 16'hFFFF;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // reaction point: rate cut on a CNP
  function automatic void cnp(input cc_cfg_t c, inout cc_state_t s, input int t);
    longint rate;
    longint alpha;
    longint cut;
    longint floor_rate;
    derive(c, s, t, s.bytes, rate, alpha);
    cut = rate - ((rate * alpha) >> 17);
    floor_rate = max64(cut, c.min_rate);
    if (floor_rate == 0) floor_rate = 1;
    s.rt0 = max64(rate, floor_rate);
    s.rc0 = floor_rate;
    s.alpha = alpha + ((ALPHA_ONE - alpha) >> c.gain);
    s.active = 1'b1;
    s.seen = 1'b1;
    s.t_cut = t & 16'hFFFF;
    s.bytes = 0;
    s.tokens = 0;
    s.t_q = t & 16'hFFFF;
  endfunction

  // reaction point: rate query at the end of a burst
  function automatic void query(input cc_cfg_t c, inout cc_state_t s, input int t,
                                input longint burst, output longint rate, output longint deficit);
    longint alpha;
    longint bytes_now;
    longint elapsed;
    longint credit;
    longint tokens;
    deficit = 0;
    if (!c.rp_en || !s.active) begin
      rate = c.line;
      return;
    end
    bytes_now = min64(s.bytes + burst, BYTES_MAX);
    derive(c, s, t, bytes_now, rate, alpha);
    s.bytes = bytes_now;
    if (rate == c.line) begin
      s.active = 1'b0;
      return;
    end
    elapsed = longint'((t - s.t_q) & 16'hFFFF);
    credit = min64(s.tokens + ((elapsed * rate) >> 8), c.bucket);
    tokens = max64(credit - burst, -DEFICIT_MAX);
    deficit = max64(-tokens, 0);
    s.tokens = tokens;
    s.t_q = t & 16'hFFFF;
  endfunction

  // pacing rate: the rate cut to its leading one and eight bits below
  function automatic longint pace_rate(longint rate);
    int lead;
    lead = 0;
    for (int i = 0; i < 24; i++) begin
      if (rate[i]) lead = i;
    end
    if (lead < 8) return rate;
    return rate & ~((longint'(1) << (lead - 8)) - 1);
  endfunction

endpackage
