// FP reference arithmetic for the bv_perm testbench, in its own scope so that its
// constants do not meet those of the RTL include files
package tb_perm_fp_pkg;
  `include "bv_ref_fp.svh"
endpackage
