// ============================================================================
// nmt_tb_rng.svh : named, reproducible random streams
// ============================================================================
// Every component draws from its own stream, hashed from the seed name and
// the component name, so that adding draws in one component never shifts the
// stimulus of another.
class nmt_tb_rng;

  local longint unsigned state;

  function new(string seed_name, string stream);
    state = hash({seed_name, "/", stream});
  endfunction

  // FNV-1a over the characters
  static function longint unsigned hash(string text);
    longint unsigned value = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < text.len(); i++) begin
      value = value ^ longint'(text[i]);
      value = value * 64'h0000_0100_0000_01b3;
    end
    return value;
  endfunction

  // splitmix64
  function longint unsigned next64();
    longint unsigned z;
    state = state + 64'h9e37_79b9_7f4a_7c15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function logic [31:0] word();
    return 32'(next64() >> 32);
  endfunction

  function int unsigned below(int unsigned bound);
    if (bound == 0) return 0;
    return int'((next64() >> 32) % longint'(bound));
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

endclass
