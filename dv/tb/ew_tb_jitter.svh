// =============================================================================
// ew_tb_jitter.svh
// Random memory timing of one AXI port
// =============================================================================

class ew_tb_jitter;

  // Knobs, all off by default
  int unsigned read_max = 0;  // extra read latency per burst, 0 to read_max
  int unsigned gap_pct = 0;  // chance of an idle R cycle
  int unsigned stall_pct = 0;  // chance that a ready-low run starts
  int unsigned stall_max = 1;  // longest ready-low run
  int unsigned b_max = 0;  // extra B delay per burst, 0 to b_max

  int unsigned runs[2];  // remaining ready-low cycles of each channel

  // Each port draws from an xorshift64* stream of its own, apart from
  // $urandom and the stimulus generator, so the knobs change no other draw
  longint unsigned state;

  function new(int unsigned seed, int unsigned stream);
    state = 64'hD1B5_4A32_D192_ED03 ^ (64'(seed) << 23);
    state ^= 64'(stream + 1) * 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
  endfunction

  function bit active();
    return read_max != 0 || gap_pct != 0 || stall_pct != 0 || b_max != 0;
  endfunction

  function int unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  // Uniform in [0, hi]
  function int unsigned upto(int unsigned hi);
    return (hi == 0) ? 0 : next() % (hi + 1);
  endfunction

  // ===========================================================================
  // Draws, none taken while a knob is off
  // ===========================================================================

  function int unsigned read_extra();
    return upto(read_max);
  endfunction

  function int unsigned b_extra();
    return upto(b_max);
  endfunction

  function bit r_gap();
    return gap_pct != 0 && upto(99) < gap_pct;
  endfunction

  // Ready low in this cycle, for runs of 1 to stall_max cycles
  function bit stall(bit channel);
    if (runs[channel] != 0) begin
      runs[channel]--;
      return 1'b1;
    end
    if (stall_pct != 0 && upto(99) < stall_pct) begin
      runs[channel] = upto(stall_max - 1);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void clear_runs();
    foreach (runs[i]) runs[i] = 0;
  endfunction

  function string describe();
    return $sformatf(
        "read +0..%0d, R gaps %0d%%, ready-low runs %0d%% of 1..%0d, B +0..%0d",
        read_max,
        gap_pct,
        stall_pct,
        stall_max,
        b_max
    );
  endfunction

endclass
