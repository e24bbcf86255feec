// ita_common_pkg: constants shared by the common cells (technology wrappers, table access).
//
// The cells are configuration independent and do not import the switch packages, so that
// they build and are tested alone.
package ita_common_pkg;

  // Largest RAM, in bits (W * D), that a RAM wrapper implements in flops under the ASAP7
  // synthesis flow; a larger array maps to the platform's macros. Only the ITA_ASAP7 build
  // reads it: simulation and lint keep every array in flops.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;
  /* verilator lint_on UNUSEDPARAM */

  // Slot claim of a table-access front end (ita_ta_front): none; a one-cycle claim every
  // WAIT cycles of waiting; a claim held from WAIT cycles after the capture until served.
  localparam int unsigned CLAIM_NONE = 0;
  localparam int unsigned CLAIM_PULSE = 1;
  localparam int unsigned CLAIM_LEVEL = 2;

endpackage : ita_common_pkg
