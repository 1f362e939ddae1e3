// =============================================================================
// tb_kv_pkg.sv
// Fetch engine testbench settings and memory pattern
// =============================================================================

package tb_kv_pkg;

  // ===========================================================================
  // Address map of the test
  // ===========================================================================

  localparam logic [47:0] K_REGION = 48'h1000_0000_0000;
  localparam logic [47:0] V_REGION = 48'h2000_0000_0000;
  localparam logic [47:0] CL_REGION = 48'h4000_0000_0000;

  // ===========================================================================
  // Run settings, written once by the testbench top
  // ===========================================================================

  int unsigned lat_min = 200;  // AR handshake to first R beat
  int unsigned lat_max = 200;
  int unsigned ar_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  bit interleave = 1'b1;
  int unsigned err_permille = 0;  // bursts answered with SLVERR or DECERR
  int unsigned err_salt = 0;
  logic [47:0] err_addr = '1;  // one burst answered with SLVERR on its first beat
  int unsigned held_limit = 0;  // entries the test may see held, 0 for the normal share

  // ===========================================================================
  // Memory contents
  // ===========================================================================

  function automatic logic [31:0] mix32(input logic [31:0] x);
    logic [31:0] h;
    h = x;
    h = h ^ (h >> 16);
    h = h * 32'h7feb352d;
    h = h ^ (h >> 15);
    h = h * 32'h846ca68b;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // Beat data is a hash of the beat address and the word index
  function automatic logic [511:0] beat_data(input logic [47:0] addr);
    logic [511:0] d;
    logic [ 31:0] a_lo;
    logic [ 31:0] a_hi;
    a_lo = addr[37:6];
    a_hi = 32'(addr[47:38]);
    for (int w = 0; w < 16; w++) begin
      d[w*32+:32] = mix32(a_lo ^ mix32(a_hi + 32'(w) * 32'h9e3779b9));
    end
    return d;
  endfunction

  // Response of one beat of a burst starting at addr
  function automatic logic [1:0] beat_resp(input logic [47:0] addr, input int unsigned len,
                                           input int unsigned beat);
    logic [31:0] h;
    int unsigned bad_beat;
    if (addr == err_addr) return (beat == 0) ? 2'b10 : 2'b00;
    if (err_permille == 0) return 2'b00;
    h = mix32(addr[39:8] ^ mix32(32'(addr[47:40]) ^ err_salt));
    if ((h % 1000) >= err_permille) return 2'b00;
    bad_beat = (h >> 12) & 3;
    if (bad_beat > len) bad_beat = len;
    if (beat != bad_beat) return 2'b00;
    return h[20] ? 2'b11 : 2'b10;
  endfunction

  function automatic logic [1:0] burst_resp(input logic [47:0] addr, input int unsigned len);
    logic [1:0] r;
    r = 2'b00;
    for (int unsigned b = 0; b <= len; b++) begin
      if (beat_resp(addr, len, b) > r) r = beat_resp(addr, len, b);
    end
    return r;
  endfunction

endpackage
