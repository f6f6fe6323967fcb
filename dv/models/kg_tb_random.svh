// Seeded random source

// Hash a readable seed name to the integer seed (32-bit FNV-1a)
function automatic int unsigned kg_seed_from_name(string name);
  int unsigned hash = 32'h811C_9DC5;
  for (int i = 0; i < name.len(); i++) begin
    hash = (hash ^ int'(name[i])) * 32'h0100_0193;
  end
  return hash;
endfunction

// Split-mix generator, so both simulators draw the same stimulus from one seed
class kg_tb_random;
  longint unsigned state;
  bit have_spare;
  real spare;

  function new(longint unsigned seed);
    state = seed ^ 64'h5851_F42D_4C95_7F2D;
    have_spare = 1'b0;
    spare = 0.0;
  endfunction

  function longint unsigned next();
    longint unsigned z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int unsigned next32();
    return int'(next() >> 32);
  endfunction

  // Draw from the open interval (0, 1)
  function real uniform();
    longint unsigned top = next() >> 11;
    return (real'(top) + 0.5) / 9007199254740992.0;
  endfunction

  // Draw an integer in [low, high]
  function int range(int low, int high);
    longint unsigned span = longint'(high) - longint'(low) + 1;
    return low + int'(next() % span);
  endfunction

  function bit chance(real probability);
    return uniform() < probability;
  endfunction

  // Draw a unit normal value (Box-Muller, the second value kept)
  function real gaussian();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 1'b0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 6.283185307179586 * uniform();
    spare = radius * $sin(angle);
    have_spare = 1'b1;
    return radius * $cos(angle);
  endfunction
endclass

// Stateless bit hash, for symbols drawn by index
function automatic bit kg_hash_bit(longint unsigned seed, longint index);
  longint unsigned z = seed + 64'h9E37_79B9_7F4A_7C15 * longint'(index + 1);
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  z = z ^ (z >> 31);
  return z[40];
endfunction
