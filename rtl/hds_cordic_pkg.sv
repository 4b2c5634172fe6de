// ============================================================================
// hds_cordic_pkg.sv : CORDIC angle tables, generated
// ============================================================================

// Written by rtl/gen/cordic_tables.py. Do not edit by hand.
// AtanTurnsF[i] is atan(2^-i) / (2 pi) rounded to nearest with F fraction bits.

// The phase-only build has no rotators, so it reads only one of the tables.
// verilog_format: off
`pragma diagnostic ignore="-Wunused-package-parameter"
// verilog_format: on

package hds_cordic_pkg;

  localparam int unsigned AtanEntries = 32;

  localparam logic [17:0] AtanTurns20[AtanEntries] = '{
      18'd131072,
      18'd77376,
      18'd40884,
      18'd20753,
      18'd10417,
      18'd5213,
      18'd2607,
      18'd1304,
      18'd652,
      18'd326,
      18'd163,
      18'd81,
      18'd41,
      18'd20,
      18'd10,
      18'd5,
      18'd3,
      18'd1,
      18'd1,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0,
      18'd0
  };

  localparam logic [19:0] AtanTurns22[AtanEntries] = '{
      20'd524288,
      20'd309505,
      20'd163534,
      20'd83012,
      20'd41667,
      20'd20854,
      20'd10430,
      20'd5215,
      20'd2608,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5,
      20'd3,
      20'd1,
      20'd1,
      20'd0,
      20'd0,
      20'd0,
      20'd0,
      20'd0,
      20'd0,
      20'd0,
      20'd0,
      20'd0,
      20'd0,
      20'd0
  };

endpackage

