// Field arithmetic and a reference t=3 solver for the scheduler testbench
package itr_tb_pkg;

`ifdef CGF_SMALL
  // Reduced build: GF(2^5) and a 16 by 16 array with one info row and column
  localparam int M = 5;
  localparam int POLY = 'h25;
  localparam int ROWS = 16;
  localparam int COLS = 16;
  localparam int GRID = 16;
  localparam int NSOLV = 4;
  localparam int VZ = 0;
  localparam int INFO_ROWS = 1;
  localparam int INFO_COLS = 1;
  localparam int HAND_A_ROWS = 1;
  localparam int PAR = 15;
  localparam int CPAR_COLS = 4;
  localparam int CPAR_GROUPS = 4;
  localparam int HIDDEN = 0;
  localparam int HP_CYCLES = 28;
`else
  localparam int M = 10;
  localparam int POLY = 'h409;
  localparam int ROWS = 1016;
  localparam int COLS = 1023;
  localparam int GRID = 1024;
  localparam int NSOLV = 16;
  localparam int VZ = 154;
  localparam int INFO_ROWS = 986;
  localparam int INFO_COLS = 993;
  localparam int HAND_A_ROWS = 887;
  localparam int PAR = 30;
  localparam int CPAR_COLS = 17;
  localparam int CPAR_GROUPS = 61;
  localparam int HIDDEN = 61;
  localparam int HP_CYCLES = 88;
`endif
  localparam int Q = (1 << M) - 1;
  localparam int SW = 3 * M;
  localparam int RW = $clog2(GRID);
  localparam int GROUPS = GRID / NSOLV;
  localparam int GW = $clog2(GROUPS);

  int gf_exp[Q];
  int gf_log[Q+1];

  // Shared by the scheduler and reverting testbenches, which count cycles and errors here
  int cyc = 0;
  int errors = 0;

  function automatic void fail_msg(string msg);
    errors++;
    if (errors <= 40) $display("ERROR [%0d] %s", cyc, msg);
    if (errors >= 1000) $fatal(1, "FAIL: stopped after %0d errors", errors);
  endfunction

  function automatic int key(int r, int c);
    return r * GRID + c;
  endfunction

  function automatic bit in_array(int r, int c);
    return r >= 0 && r < ROWS && c >= 0 && c < COLS && !(r == 0 && c < VZ);
  endfunction

  function automatic void gf_init();
    int x = 1;
    for (int i = 0; i < Q; i++) begin
      gf_exp[i] = x;
      gf_log[x] = i;
      x = x << 1;
      if (x & (Q + 1)) x = x ^ POLY;
    end
  endfunction

  function automatic int gf_mul(int a, int b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[(gf_log[a]+gf_log[b])%Q];
  endfunction

  function automatic int gf_div(int a, int b);
    if (a == 0) return 0;
    return gf_exp[(gf_log[a]-gf_log[b]+Q)%Q];
  endfunction

  function automatic int gf_pow_alpha(int e);
    int k = e % Q;
    if (k < 0) k += Q;
    return gf_exp[k];
  endfunction

  // {S5, S3, S1} of a single one at degree d
  function automatic logic [SW-1:0] syn_deg(int d);
    return {M'(gf_pow_alpha(5 * d)), M'(gf_pow_alpha(3 * d)), M'(gf_pow_alpha(d))};
  endfunction

  function automatic int row_len(int r);
    return (r == 0) ? COLS - 1 - VZ : COLS - 1;
  endfunction

  function automatic int col_len(int c);
    return (c < VZ) ? ROWS - 2 : ROWS - 1;
  endfunction

  // Kept in a class so that the solver is compiled once and not inlined at every call
  class itr_solver;
    // Peterson locator, then every degree of the field is tried as a root. The pattern found is
    // accepted only if its own syndrome matches, so a success is exactly a weight-3-or-less pattern.
    static function void run(input logic [SW-1:0] syn, input int len, output bit fail,
                             output int nerr, output int deg[3]);
      int s1, s3, s5, d, sig1, sig2, sig3, v, found;
      int lsig[4];
      logic [SW-1:0] check;
      fail = 0;
      nerr = 0;
      deg  = '{0, 0, 0};
      if (syn == 0) return;
      s1 = int'(syn[M-1:0]);
      s3 = int'(syn[2*M-1:M]);
      s5 = int'(syn[3*M-1:2*M]);
      d  = gf_mul(s1, gf_mul(s1, s1)) ^ s3;
      if (d == 0) begin
        sig1 = s1;
        sig2 = 0;
        sig3 = 0;
      end else begin
        sig1 = s1;
        sig2 = gf_div(gf_mul(gf_mul(s1, s1), s3) ^ s5, d);
        sig3 = d ^ gf_mul(s1, sig2);
      end
      v = (sig3 != 0) ? 3 : (sig2 != 0) ? 2 : (sig1 != 0) ? 1 : 0;
      if (v == 0) begin
        fail = 1;
        return;
      end
      lsig[1] = sig1;
      lsig[2] = sig2;
      lsig[3] = sig3;
      found   = 0;
      for (int j = 0; j < Q; j++) begin
        int acc = gf_pow_alpha(j * v);
        for (int i = 1; i <= v; i++) acc ^= gf_mul(lsig[i], gf_pow_alpha(j * (v - i)));
        if (acc == 0) begin
          if (found < 3) deg[found] = j;
          found++;
        end
      end
      if (found != v) begin
        fail = 1;
        deg  = '{0, 0, 0};
        return;
      end
      check = 0;
      for (int i = 0; i < v; i++) begin
        if (deg[i] > len) fail = 1;
        check ^= syn_deg(deg[i]);
      end
      if (check != syn) fail = 1;
      if (fail) begin
        deg = '{0, 0, 0};
        return;
      end
      nerr = v;
    endfunction
  endclass

  function automatic void bch_solve(input logic [SW-1:0] syn, input int len, output bit fail,
                                    output int nerr, output int deg[3]);
    itr_solver::run(syn, len, fail, nerr, deg);
  endfunction

endpackage
