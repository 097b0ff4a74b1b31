// Reference model with its fault oracle tied to the TLB model
package bv_tb_ref_pkg;
  import bv_ref_pkg::*;
  import bv_tb_pkg::*;

  class bv_tb_ref extends bv_ref_model;
    virtual function int unsigned xlate_fault(longint unsigned va, bit is_store);
      return oracle_fault(va, is_store);
    endfunction
  endclass

endpackage
