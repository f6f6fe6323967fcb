// Weil ranging codes from Legendre sequences

class kg_weil_code;
  static bit legendre_primary[PRIMARY_N];
  static bit legendre_secondary[SECONDARY_N];
  static bit built = 1'b0;

  // Mark the quadratic residues of both lengths
  static function void build();
    if (built) return;
    foreach (legendre_primary[k]) legendre_primary[k] = 1'b0;
    foreach (legendre_secondary[k]) legendre_secondary[k] = 1'b0;
    for (longint x = 1; x < PRIMARY_N; x++) legendre_primary[int'((x*x)%PRIMARY_N)] = 1'b1;
    for (longint x = 1; x < SECONDARY_N; x++) legendre_secondary[int'((x*x)%SECONDARY_N)] = 1'b1;
    built = 1'b1;
  endfunction

  static function bit legendre(bit secondary, int k);
    build();
    return secondary ? legendre_secondary[k] : legendre_primary[k];
  endfunction

  // Return chip n of C(n; w, p) = W((n + p - 1) mod N; w), W(k) = L(k) xor L(k + w)
  static function bit chip(bit secondary, int w, int p, int n);
    int length = secondary ? SECONDARY_N : PRIMARY_N;
    int a = (n + p - 1) % length;
    int b = (a + w) % length;
    return legendre(secondary, a) ^ legendre(secondary, b);
  endfunction

  // Fill a whole truncated code
  static function void fill(bit secondary, int w, int p, ref bit chips[]);
    int code_length = secondary ? SECONDARY_LEN : PRIMARY_LEN;
    chips = new[code_length];
    foreach (chips[n]) chips[n] = chip(secondary, w, p, n);
  endfunction
endclass
