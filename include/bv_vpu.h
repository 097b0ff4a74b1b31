/* bayadere-VPU software view: CSRs, vtype fields, trap causes, custom instructions */
#ifndef BV_VPU_H
#define BV_VPU_H

/* Vector geometry */
#define BV_VLEN 512
#define BV_VLENB 64
#define BV_ELEN 64

/* Vector CSRs */
#define BV_CSR_VSTART 0x008
#define BV_CSR_VXSAT 0x009
#define BV_CSR_VXRM 0x00A
#define BV_CSR_VCSR 0x00F
#define BV_CSR_VL 0xC20
#define BV_CSR_VTYPE 0xC21
#define BV_CSR_VLENB 0xC22

/* vtype fields */
#define BV_VTYPE_VLMUL_SHIFT 0
#define BV_VTYPE_VLMUL_MASK 0x7
#define BV_VTYPE_VSEW_SHIFT 3
#define BV_VTYPE_VSEW_MASK 0x7
#define BV_VTYPE_VTA_SHIFT 6
#define BV_VTYPE_VMA_SHIFT 7
#define BV_VTYPE_VILL_SHIFT 63

#define BV_VSEW_8 0
#define BV_VSEW_16 1
#define BV_VSEW_32 2
#define BV_VSEW_64 3

#define BV_VLMUL_1 0
#define BV_VLMUL_2 1
#define BV_VLMUL_4 2
#define BV_VLMUL_8 3
#define BV_VLMUL_F8 5
#define BV_VLMUL_F4 6
#define BV_VLMUL_F2 7

#define BV_VTYPE(vsew, vlmul, vta, vma)                                    \
  (((vlmul) << BV_VTYPE_VLMUL_SHIFT) | ((vsew) << BV_VTYPE_VSEW_SHIFT) |   \
   ((vta) << BV_VTYPE_VTA_SHIFT) | ((vma) << BV_VTYPE_VMA_SHIFT))

/* Fixed-point rounding modes (vxrm) */
#define BV_VXRM_RNU 0
#define BV_VXRM_RNE 1
#define BV_VXRM_RDN 2
#define BV_VXRM_ROD 3

/* Exception causes reported by the unit */
#define BV_CAUSE_ILLEGAL_INSN 2
#define BV_CAUSE_LOAD_MISALIGNED 4
#define BV_CAUSE_LOAD_ACCESS 5
#define BV_CAUSE_STORE_MISALIGNED 6
#define BV_CAUSE_STORE_ACCESS 7
#define BV_CAUSE_LOAD_PAGE 13
#define BV_CAUSE_STORE_PAGE 15

/* Custom-2 encodings (OP-V layout, vm = 1) */
#define BV_OPC_CUSTOM2 0x5B
#define BV_F3_DOT_IEEE 1
#define BV_F3_DOT_BF16 2
#define BV_F6_VFTRV4 0x00
#define BV_F6_VFDOT4 0x01
#define BV_F7_VFTRV4 ((BV_F6_VFTRV4 << 1) | 1)
#define BV_F7_VFDOT4 ((BV_F6_VFDOT4 << 1) | 1)

/* Instruction words from register numbers */
#define BV_INSN_OPV(f6, f3, vd, vs2, vs1)                                   \
  (((f6) << 26) | (1 << 25) | ((vs2) << 20) | ((vs1) << 15) | ((f3) << 12) | \
   ((vd) << 7) | BV_OPC_CUSTOM2)
#define BV_INSN_VFTRV4(vd, vs2, vs1) BV_INSN_OPV(BV_F6_VFTRV4, BV_F3_DOT_IEEE, vd, vs2, vs1)
#define BV_INSN_VFDOT4(vd, vs2, vs1) BV_INSN_OPV(BV_F6_VFDOT4, BV_F3_DOT_IEEE, vd, vs2, vs1)
#define BV_INSN_VFDOT4BF(vd, vs2, vs1) BV_INSN_OPV(BV_F6_VFDOT4, BV_F3_DOT_BF16, vd, vs2, vs1)

/*
 * The assembler's .insn r form takes x registers only, so the vector register
 * numbers are passed as plain numbers and placed through the matching x register
 * fields (rd = vd, rs1 = vs1, rs2 = vs2). Example: vftrv4 4, 8, 12 in a .S file,
 * or BV_VFTRV4(4, 8, 12) in C, computes v4 from the vertices in v8 and the matrix
 * in v12.
 */
#ifdef __ASSEMBLER__

.macro vftrv4 vd, vs2, vs1
  .insn r 0x5B, 1, 0x01, x\vd, x\vs1, x\vs2
.endm

.macro vfdot4 vd, vs2, vs1
  .insn r 0x5B, 1, 0x03, x\vd, x\vs1, x\vs2
.endm

.macro vfdot4bf vd, vs2, vs1
  .insn r 0x5B, 2, 0x03, x\vd, x\vs1, x\vs2
.endm

#else

#define BV_STR(x) #x
#define BV_XSTR(x) BV_STR(x)
#define BV_INSN_R(f3, f7, vd, vs2, vs1)                                      \
  __asm__ volatile(".insn r 0x5B, " BV_XSTR(f3) ", " BV_XSTR(f7) ", x" BV_XSTR(vd) \
                   ", x" BV_XSTR(vs1) ", x" BV_XSTR(vs2)::: "memory")

#define BV_VFTRV4(vd, vs2, vs1) BV_INSN_R(1, 0x01, vd, vs2, vs1)
#define BV_VFDOT4(vd, vs2, vs1) BV_INSN_R(1, 0x03, vd, vs2, vs1)
#define BV_VFDOT4BF(vd, vs2, vs1) BV_INSN_R(2, 0x03, vd, vs2, vs1)

#endif

#endif
