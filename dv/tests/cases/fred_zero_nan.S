# ordered FP reductions with signed zeros and NaNs, in RNE and RDN, at every FP width

    .option norvc

    # One reduction of row r of format f with scalar s and mask m; vd and flags are kept
    .macro zcase op, sew, rowdata, scalar, mask, avl
    la a0, \rowdata
    vl1re8.v v16, (a0)
    la a0, \scalar
    vl1re8.v v24, (a0)
    la a0, \mask
    vl1re8.v v0, (a0)
    vl1re8.v v8, (s2)
    li t1, \avl
    vsetvli t0, t1, \sew, m1, tu, mu
    \op v8, v16, v24, v0.t
    vs1r.v v8, (s0)
    addi s0, s0, 64
    fsflags t3, zero
    .endm

    # Every row; the scalar table is f's own, or the wider one for a widening op
    .macro zrows op, sew, f, sf
    zcase \op, \sew, \f\()_r1, \sf\()_n, mask_all, 4
    zcase \op, \sew, \f\()_r2, \sf\()_n, mask_all, 3
    zcase \op, \sew, \f\()_r3, \sf\()_z, mask_all, 2
    zcase \op, \sew, \f\()_r4, \sf\()_z, mask_all, 2
    zcase \op, \sew, \f\()_r5, \sf\()_n, mask_0_2, 3
    zcase \op, \sew, \f\()_r6, \sf\()_z, mask_all, 3
    zcase \op, \sew, \f\()_r7, \sf\()_z, mask_all, 3
    zcase \op, \sew, \f\()_r8, \sf\()_z, mask_all, 3
    zcase \op, \sew, \f\()_r9, \sf\()_n, mask_0_2, 3
    zcase \op, \sew, \f\()_r10, \sf\()_s, mask_none, 4
    zcase \op, \sew, \f\()_r10, \sf\()_s, mask_0, 4
    zcase \op, \sew, \f\()_r10, \sf\()_p, mask_none, 2
    zcase \op, \sew, \f\()_r13, \sf\()_z, mask_all, 2
    zcase \op, \sew, \f\()_r14, \sf\()_n, mask_1, 2
    zcase \op, \sew, \f\()_r14, \sf\()_z, mask_0, 2
    zcase \op, \sew, \f\()_r6, \sf\()_n, mask_0_2, 3
    .endm

    .text
    .globl _start
_start:
    la s0, out
    la s2, fill

    .irp mode, 0, 2
    fsrmi \mode
    .irp op, vfredosum.vs, vfredusum.vs
    zrows \op, e16, h, h
    zrows \op, e32, s, s
    zrows \op, e64, d, d
    .endr
    zrows vfwredosum.vs, e16, h, s
    zrows vfwredosum.vs, e32, s, d
    zrows vfwredusum.vs, e16, h, s
    .endr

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
fill:
    .set i, 0
    .rept 64
    .byte 0xa0 ^ i
    .set i, i + 1
    .endr

    # Four elements a row: Z +0, N -0, one, two, M minus one, Q quiet NaN, S signaling
    # NaN, P negative quiet NaN with a payload, I +inf, J -inf
    .macro rows f, kind, width, zero, neg, one, two, mone, qnan, snan, pnan, inf, ninf
    .balign 64
\f\()_r1:
    \kind \neg, \neg, \neg, \neg
    .balign 64
\f\()_r2:
    \kind \neg, \zero, \neg, \zero
    .balign 64
\f\()_r3:
    \kind \neg, \neg, \zero, \zero
    .balign 64
\f\()_r4:
    \kind \one, \mone, \zero, \zero
    .balign 64
\f\()_r5:
    \kind \neg, \snan, \neg, \zero
    .balign 64
\f\()_r6:
    \kind \one, \snan, \two, \zero
    .balign 64
\f\()_r7:
    \kind \one, \qnan, \two, \zero
    .balign 64
\f\()_r8:
    \kind \one, \pnan, \two, \zero
    .balign 64
\f\()_r9:
    \kind \neg, \pnan, \neg, \zero
    .balign 64
\f\()_r10:
    \kind \one, \one, \one, \one
    .balign 64
\f\()_r13:
    \kind \inf, \ninf, \zero, \zero
    .balign 64
\f\()_r14:
    \kind \zero, \neg, \zero, \zero
    .balign 64
\f\()_z:
    \kind \zero
    .balign 64
\f\()_n:
    \kind \neg
    .balign 64
\f\()_s:
    \kind \snan
    .balign 64
\f\()_p:
    \kind \pnan
    .balign 64
    .endm

    rows h, .hword, 2, 0, 0x8000, 0x3c00, 0x4000, 0xbc00, 0x7e00, 0x7d01, 0xfe35, 0x7c00, 0xfc00
    rows s, .word, 4, 0, 0x80000000, 0x3f800000, 0x40000000, 0xbf800000, 0x7fc00000, 0x7f800201, 0xffc12345, 0x7f800000, 0xff800000
    rows d, .dword, 8, 0, 0x8000000000000000, 0x3ff0000000000000, 0x4000000000000000, 0xbff0000000000000, 0x7ff8000000000000, 0x7ff0000000000401, 0xfff8123456789abc, 0x7ff0000000000000, 0xfff0000000000000

mask_all:
    .byte 0xff
    .balign 64
mask_none:
    .byte 0x00
    .balign 64
mask_0:
    .byte 0x01
    .balign 64
mask_1:
    .byte 0x02
    .balign 64
mask_0_2:
    .byte 0x05
    .balign 64
out:
    .space 64 * 300
    .balign 64
data_end:
