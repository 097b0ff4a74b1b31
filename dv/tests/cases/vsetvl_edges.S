# vsetvli, vsetivli and vsetvl over every SEW and LMUL, AVL edges and vill encodings

    .option norvc

    # AVL edges around VLMAX, which the rs1 = x0 form returns in s3
    .macro avl_edges sew, lmul, tail, mask
    vsetvli s3, zero, \sew, \lmul, \tail, \mask
    vsetvli t0, zero, \sew, \lmul, \tail, \mask
    li s1, 0
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    li s1, 1
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    addi s1, s3, -1
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    vsetvli t0, s3, \sew, \lmul, \tail, \mask
    addi s1, s3, 1
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    slli s1, s3, 1
    addi s1, s1, -1
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    slli s1, s3, 1
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    addi s1, s1, 1
    vsetvli zero, s1, \sew, \lmul, \tail, \mask
    li s1, -1
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    li s1, 1
    slli s1, s1, 63
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    li s1, 0x100000001
    vsetvli t0, s1, \sew, \lmul, \tail, \mask
    vsetivli t0, 0, \sew, \lmul, \tail, \mask
    vsetivli t0, 1, \sew, \lmul, \tail, \mask
    vsetivli zero, 16, \sew, \lmul, \tail, \mask
    vsetivli t0, 31, \sew, \lmul, \tail, \mask
    .endm

    .text
    .globl _start
_start:
    .irp sew, e8, e16, e32, e64
    .irp lmul, mf8, mf4, mf2, m1, m2, m4, m8
    avl_edges \sew, \lmul, ta, ma
    .endr
    .endr

    .irp lmul, mf2, m1, m8
    avl_edges e16, \lmul, tu, mu
    avl_edges e32, \lmul, ta, mu
    avl_edges e64, \lmul, tu, ma
    .endr

    # reserved vtype immediates set vill and clear vl
    li s1, 9
    vsetvli t0, s1, e8, m1, ta, ma
    vsetvli t0, s1, 0x004
    vsetvli t0, s1, e16, m1, ta, ma
    vsetvli t0, s1, 0x020
    vsetvli t0, s1, e8, m1, ta, ma
    vsetvli t0, s1, 0x03b
    vsetvli t0, s1, e8, m1, ta, ma
    vsetvli t0, s1, 0x100
    vsetvli t0, s1, e8, m1, ta, ma
    vsetvli t0, s1, 0x7ff
    vsetivli t0, 7, e8, m1, ta, ma
    vsetivli t0, 7, 0x3fc

    # keep vl across a change that keeps the SEW/LMUL ratio
    li s1, 21
    vsetvli t0, s1, e16, m1, ta, ma
    vsetvli zero, zero, e32, m2, ta, ma
    vsetvli zero, zero, e8, mf2, tu, mu
    vsetvli zero, zero, e64, m4, ta, mu
    li s1, 1000
    vsetvli t0, s1, e8, m8, ta, ma
    vsetvli zero, zero, e64, m8, ta, ma
    vsetvli t0, s1, e64, m1, ta, ma
    vsetvli zero, zero, e8, mf8, tu, mu
    vsetvli t0, zero, e32, mf2, ta, ma
    vsetvli zero, zero, e16, mf4, tu, ma

    # vsetvl over a table of valid and reserved vtype values
    la s4, vtype_table
    la s5, vtype_table_end
1:
    ld s6, 0(s4)
    li s1, 5
    vsetvl t0, s1, s6
    li s1, 600
    vsetvl t0, s1, s6
    vsetvl t0, zero, s6
    li s1, -1
    vsetvl zero, s1, s6
    addi s4, s4, 8
    bltu s4, s5, 1b

    # vl read back after the last vill and a valid setting
    csrr t1, vl
    csrr t2, vtype
    li s1, 17
    vsetvli t0, s1, e32, m4, tu, ma
    csrr t1, vl
    csrr t2, vtype
    csrr t3, vlenb
    la a0, results
    sd t0, 0(a0)
    sd t1, 8(a0)
    sd t2, 16(a0)
    sd t3, 24(a0)

    # dump region and exit
    la a1, data_begin
    la a2, data_end
    sub a2, a2, a1
    li a0, 1
    li a7, 64
    ecall
    li a0, 0
    li a7, 93
    ecall

    .data
    .balign 64
data_begin:
vtype_table:
    # every valid SEW, LMUL and policy
    .set vsew, 0
    .rept 4
    .set vlmul, 0
    .rept 8
    .dword (vsew << 3) | vlmul, 0xc0 | (vsew << 3) | vlmul
    .set vlmul, vlmul + 1
    .endr
    .set vsew, vsew + 1
    .endr
    # SEW above ELEN, reserved bits and the vill bit itself
    .dword 0x20, 0x28, 0x30, 0x38, 0x21, 0x3f
    .dword 0x100, 0x200, 0x400, 0x8000, 0x4000000000000000, 0x8000000000000000
    .dword 0x8000000000000010, 0x0000000100000010
vtype_table_end:
results:
    .zero 32
    .balign 64
data_end:
