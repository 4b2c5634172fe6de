// ============================================================================
// hds_cal_model_pkg.sv : calibration plant and reference model
// ============================================================================

// The package holds several classes per file, and each bench reads only part
// of their members.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package hds_cal_model_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  // --------------------------------------------------------------------------
  // Complex arithmetic in double precision, angles in turns
  // --------------------------------------------------------------------------
  localparam real TurnRadians = 6.283185307179586;

  typedef struct {
    real re;
    real im;
  } cplx_t;

  function automatic cplx_t cplx(real re, real im);
    cplx_t value;
    value.re = re;
    value.im = im;
    return value;
  endfunction

  function automatic cplx_t polar(real magnitude, real turns);
    return cplx(magnitude * $cos(TurnRadians * turns), magnitude * $sin(TurnRadians * turns));
  endfunction

  function automatic cplx_t cadd(cplx_t a, cplx_t b);
    return cplx(a.re + b.re, a.im + b.im);
  endfunction

  function automatic cplx_t csub(cplx_t a, cplx_t b);
    return cplx(a.re - b.re, a.im - b.im);
  endfunction

  function automatic cplx_t cmul(cplx_t a, cplx_t b);
    return cplx(a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re);
  endfunction

  function automatic cplx_t cconj(cplx_t a);
    return cplx(a.re, -a.im);
  endfunction

  function automatic cplx_t cscale(cplx_t a, real factor);
    return cplx(a.re * factor, a.im * factor);
  endfunction

  function automatic cplx_t cdiv(cplx_t a, cplx_t b);
    real norm;
    norm = b.re * b.re + b.im * b.im;
    return cscale(cmul(a, cconj(b)), 1.0 / norm);
  endfunction

  function automatic real cabs2(cplx_t a);
    return a.re * a.re + a.im * a.im;
  endfunction

  function automatic real cabs(cplx_t a);
    return $sqrt(cabs2(a));
  endfunction

  function automatic real carg(cplx_t a);
    return $atan2(a.im, a.re) / TurnRadians;
  endfunction

  // Into [-1/2, 1/2) turn
  function automatic real wrap_turns(real turns);
    return turns - $floor(turns + 0.5);
  endfunction

  function automatic real db20(real ratio);
    return 20.0 * $log10(ratio);
  endfunction

  function automatic int round_sat16(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) return 32767;
    if (rounded < -32767.0) return -32767;
    return int'(rounded);
  endfunction

  `include "hds_cal_plant.svh"
  `include "hds_cal_reference.svh"
  `include "hds_cal_solver_model.svh"

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
