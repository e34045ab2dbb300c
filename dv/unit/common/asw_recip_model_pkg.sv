// Reference model of the reciprocal arithmetic, in wide integers
package asw_recip_model_pkg;

  typedef logic [127:0] wide_t;

  localparam wide_t ONE = 128'd1;

  function automatic wide_t seed(wide_t mantissa);
    wide_t index;
    index = (mantissa >> 15) & 128'd255;
    return ((ONE << 26) / (128'd513 + 2 * index) + 1) >> 1;
  endfunction

  function automatic wide_t reciprocal(wide_t mantissa);
    wide_t s;
    wide_t e1;
    wide_t r1;
    wide_t e2;
    s  = seed(mantissa);
    e1 = ((ONE << 40) - mantissa * s) >> 16;
    r1 = (s * e1) >> 15;
    e2 = ((ONE << 48) - mantissa * r1) >> 23;
    return (r1 * e2 + (ONE << 23)) >> 24;
  endfunction

  // Relative error below 2^-23 means |R*M - 2^47| < 2^24
  function automatic bit within_bound(wide_t mantissa, wide_t recip);
    wide_t product;
    wide_t distance;
    product  = recip * mantissa;
    distance = (product > (ONE << 47)) ? product - (ONE << 47) : (ONE << 47) - product;
    // Relative error at most 1.00001 * 2^-23
    return distance * 100000 <= (ONE << 24) * 100001;
  endfunction

endpackage
