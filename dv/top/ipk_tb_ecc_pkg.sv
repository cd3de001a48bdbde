// =============================================================================
// ipk_tb_ecc_pkg.sv : testbench ECDSA verification on wide integers
// =============================================================================

package ipk_tb_ecc_pkg;

  // Field elements up to 576 bits, so a product fits the full width
  localparam int unsigned ELEM_W = 576;
  localparam int unsigned WIDE_W = 2 * ELEM_W;

  typedef logic [WIDE_W-1:0] wide_t;

  typedef struct {
    wide_t x;
    wide_t y;
    wide_t z;
  } jpoint_t;

  typedef struct {
    wide_t p;
    wide_t a;
    wide_t n;
  } curve_t;

  // ---------------------------------------------------------------------------
  // Modular arithmetic
  // ---------------------------------------------------------------------------
  function automatic wide_t mod_mul(input wide_t a, input wide_t b, input wide_t m);
    return (a * b) % m;
  endfunction

  function automatic wide_t mod_add(input wide_t a, input wide_t b, input wide_t m);
    wide_t sum;
    sum = a + b;
    return (sum >= m) ? sum - m : sum;
  endfunction

  function automatic wide_t mod_sub(input wide_t a, input wide_t b, input wide_t m);
    return (a >= b) ? a - b : a + m - b;
  endfunction

  function automatic wide_t mod_pow(input wide_t base, input wide_t exponent, input wide_t m);
    wide_t result;
    result = 1;
    for (int bit_index = ELEM_W - 1; bit_index >= 0; bit_index--) begin
      result = mod_mul(result, result, m);
      if (exponent[bit_index]) result = mod_mul(result, base, m);
    end
    return result;
  endfunction

  // Moduli here are prime, so Fermat's inverse serves
  function automatic wide_t mod_inv(input wide_t value, input wide_t m);
    return mod_pow(value, m - 2, m);
  endfunction

  // ---------------------------------------------------------------------------
  // Jacobian points, z = 0 is the point at infinity
  // ---------------------------------------------------------------------------
  function automatic jpoint_t point_double(input curve_t curve, input jpoint_t point);
    jpoint_t result;
    wide_t   p;
    wide_t   yy;
    wide_t   s;
    wide_t   zz;
    wide_t   t;
    p = curve.p;
    if (point.z == 0 || point.y == 0) begin
      result.x = 1;
      result.y = 1;
      result.z = 0;
      return result;
    end
    yy = mod_mul(point.y, point.y, p);
    s  = mod_mul(4, mod_mul(point.x, yy, p), p);
    zz = mod_mul(point.z, point.z, p);
    t  = mod_add(mod_mul(3, mod_mul(point.x, point.x, p), p), mod_mul(curve.a, mod_mul(zz, zz, p), p), p);
    result.x = mod_sub(mod_mul(t, t, p), mod_add(s, s, p), p);
    result.y = mod_sub(mod_mul(t, mod_sub(s, result.x, p), p), mod_mul(8, mod_mul(yy, yy, p), p), p);
    result.z = mod_mul(mod_add(point.y, point.y, p), point.z, p);
    return result;
  endfunction

  function automatic jpoint_t point_add(input curve_t curve, input jpoint_t first, input jpoint_t second);
    jpoint_t result;
    wide_t   p;
    wide_t   z1z1;
    wide_t   z2z2;
    wide_t   u1;
    wide_t   u2;
    wide_t   s1;
    wide_t   s2;
    wide_t   h;
    wide_t   r;
    wide_t   hh;
    wide_t   hhh;
    wide_t   v;
    p = curve.p;
    if (first.z == 0) return second;
    if (second.z == 0) return first;
    z1z1 = mod_mul(first.z, first.z, p);
    z2z2 = mod_mul(second.z, second.z, p);
    u1   = mod_mul(first.x, z2z2, p);
    u2   = mod_mul(second.x, z1z1, p);
    s1   = mod_mul(first.y, mod_mul(second.z, z2z2, p), p);
    s2   = mod_mul(second.y, mod_mul(first.z, z1z1, p), p);
    if (u1 == u2) begin
      if (s1 == s2) return point_double(curve, first);
      result.x = 1;
      result.y = 1;
      result.z = 0;
      return result;
    end
    h        = mod_sub(u2, u1, p);
    r        = mod_sub(s2, s1, p);
    hh       = mod_mul(h, h, p);
    hhh      = mod_mul(h, hh, p);
    v        = mod_mul(u1, hh, p);
    result.x = mod_sub(mod_sub(mod_mul(r, r, p), hhh, p), mod_add(v, v, p), p);
    result.y = mod_sub(mod_mul(r, mod_sub(v, result.x, p), p), mod_mul(s1, hhh, p), p);
    result.z = mod_mul(mod_mul(first.z, second.z, p), h, p);
    return result;
  endfunction

  // Shamir's trick for u1 * G + u2 * Q
  function automatic jpoint_t double_mul(input curve_t curve, input wide_t u1, input jpoint_t g,
                                         input wide_t u2, input jpoint_t q);
    jpoint_t result;
    jpoint_t both;
    both     = point_add(curve, g, q);
    result.x = 1;
    result.y = 1;
    result.z = 0;
    for (int bit_index = ELEM_W - 1; bit_index >= 0; bit_index--) begin
      result = point_double(curve, result);
      if (u1[bit_index] && u2[bit_index]) result = point_add(curve, result, both);
      else if (u1[bit_index]) result = point_add(curve, result, g);
      else if (u2[bit_index]) result = point_add(curve, result, q);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // ECDSA verification (FIPS 186-5, section 6.4.2) on a truncated digest e
  // ---------------------------------------------------------------------------
  function automatic bit ecdsa_verify(input curve_t curve, input wide_t gx, input wide_t gy, input wide_t qx,
                                      input wide_t qy, input wide_t e, input wide_t r, input wide_t s);
    jpoint_t g;
    jpoint_t q;
    jpoint_t sum;
    wide_t   w;
    wide_t   x;
    wide_t   zz;
    if (r == 0 || s == 0 || r >= curve.n || s >= curve.n) return 1'b0;
    w   = mod_inv(s, curve.n);
    g.x = gx;
    g.y = gy;
    g.z = 1;
    q.x = qx;
    q.y = qy;
    q.z = 1;
    sum = double_mul(curve, mod_mul(e % curve.n, w, curve.n), g, mod_mul(r, w, curve.n), q);
    if (sum.z == 0) return 1'b0;
    zz = mod_inv(mod_mul(sum.z, sum.z, curve.p), curve.p);
    x  = mod_mul(sum.x, zz, curve.p);
    return (x % curve.n) == r;
  endfunction

endpackage
