# FP arithmetic, sign injection, conversions and compares at SEW 16, 32 and 64, masked

    .option norvc

    # keep a result group in the output area
    .macro keep reg
    vs4r.v \reg, (s0)
    addi s0, s0, 256
    .endm

    # one block of operations at SEW w and LMUL lmul under rounding mode rm
    .macro fp_block w, lmul, avl, rm, xs, ys, wide, scalar, fmv
    fsrmi \rm
    li t1, \avl
    vsetvli t0, t1, e\w, \lmul, tu, mu
    la a0, \xs
    vle\w\().v v4, (a0)
    la a0, \ys
    vle\w\().v v8, (a0)
    la a0, masks + \rm
    vlm.v v0, (a0)
    li t2, \scalar
    \fmv fa0, t2

    # arithmetic
    vfadd.vv v16, v4, v8, v0.t
    vfsub.vf v16, v4, fa0
    keep v16
    vfmul.vv v16, v4, v8
    vfrsub.vf v16, v8, fa0, v0.t
    keep v16

    # min, max and sign injection
    vfmin.vv v16, v4, v8, v0.t
    keep v16
    vfmax.vf v16, v4, fa0
    keep v16
    vfsgnj.vv v16, v4, v8
    vfsgnjn.vv v16, v8, v4, v0.t
    keep v16
    vfsgnjx.vf v16, v4, fa0
    keep v16

    # conversions at one width
    vfcvt.x.f.v v16, v4
    keep v16
    vfcvt.xu.f.v v16, v8, v0.t
    keep v16
    vfcvt.rtz.x.f.v v16, v8
    keep v16
    vfcvt.f.x.v v16, v8
    keep v16
    vfcvt.f.xu.v v16, v4, v0.t
    keep v16

    # widening and narrowing below SEW 64
    .if \w < 64
    vfwcvt.f.f.v v16, v4
    keep v16
    vfwcvt.f.f.v v16, v8, v0.t
    keep v16
    vfwcvt.x.f.v v16, v4
    keep v16
    vfwcvt.rtz.xu.f.v v16, v8
    keep v16
    vfwcvt.f.x.v v16, v8, v0.t
    keep v16
    la a0, \wide
    vl4re64.v v24, (a0)
    vfncvt.f.f.w v16, v24
    keep v16
    vfncvt.rod.f.f.w v16, v24, v0.t
    keep v16
    vfncvt.x.f.w v16, v24
    keep v16
    vfncvt.rtz.xu.f.w v16, v24
    keep v16
    vfncvt.f.x.w v16, v24, v0.t
    keep v16
    .endif

    # compares into masks
    vmfeq.vv v20, v4, v8
    vmflt.vv v21, v4, v8, v0.t
    vmfle.vv v22, v8, v4
    vmfne.vf v23, v4, fa0
    keep v20
    vmfgt.vf v20, v8, fa0, v0.t
    vmfge.vf v21, v4, fa0
    vmflt.vf v22, v8, fa0
    vmfle.vf v23, v4, fa0, v0.t
    keep v20

    # merges and scalar moves
    vfmerge.vfm v16, v4, fa0, v0
    keep v16
    vfmv.v.f v16, fa0
    vfmv.s.f v17, fa0
    vfmv.f.s fa1, v4
    vfmv.f.s fa2, v16
    keep v16

    # flags of the block
    fsflags t3, zero
    sd t3, 0(s0)
    fsd fa1, 8(s0)
    addi s0, s0, 64
    .endm

    .text
    .globl _start
_start:
    la s0, out
    fp_block 16, m1, 29, 0, x16, y16, w32, 0x3555, fmv.h.x
    fp_block 32, m1, 13, 1, x32, y32, w64, 0xc0490fdb, fmv.w.x
    fp_block 64, m1, 5, 2, x64, y64, w64, 0x3fd5555555555555, fmv.d.x
    fp_block 16, m2, 59, 3, x16, y16, w32, 0xfbff, fmv.h.x
    fp_block 32, m2, 27, 4, x32, y32, w64, 0x00000001, fmv.w.x
    fp_block 64, m2, 16, 0, x64, y64, w64, 0x7ff4000000000000, fmv.d.x
    fp_block 16, m1, 32, 1, y16, x16, w32, 0x7e00, fmv.h.x
    fp_block 32, m1, 16, 2, y32, x32, w64, 0x80000000, fmv.w.x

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
masks:
    .byte 0xb5, 0x6e, 0x0f, 0xf0, 0x99, 0x5a, 0xc3, 0x3c
    .byte 0x81, 0x7e, 0x24, 0xdb, 0x55, 0xaa, 0x01, 0xfe
    .balign 64

    # FP16 zeros, infinities, NaNs, subnormals, limits and ordinary values
x16:
    .hword 0x0000, 0x8000, 0x7c00, 0xfc00, 0x7e00, 0x7d00, 0xfe01, 0x0001
    .hword 0x03ff, 0x0400, 0x7bff, 0xfbff, 0x3c00, 0xbc00, 0x3c01, 0x3555
    .hword 0x5640, 0xc900, 0x4248, 0x3800, 0x3e00, 0x4100, 0xc100, 0x7800
    .hword 0x77ff, 0x0200, 0x8200, 0x1400, 0x5bff, 0x6000, 0xd800, 0x3bff
    .set index, 0
    .rept 32
    .hword ((index & 1) << 15) | ((9 + index % 13) << 10) | ((index * 0x2b7) & 0x3ff)
    .set index, index + 1
    .endr
y16:
    .hword 0x8000, 0x0000, 0x7c00, 0x7c00, 0x3c00, 0x3c00, 0x7e00, 0x8001
    .hword 0x0401, 0x83ff, 0x7bff, 0x7bff, 0x3c00, 0x3c00, 0xbc00, 0xb555
    .hword 0xd640, 0x4900, 0x4247, 0xb800, 0x4200, 0xc100, 0xc100, 0x7800
    .hword 0x0001, 0x8200, 0x0200, 0x9400, 0x5c00, 0xe000, 0x5800, 0xfc00
    .rept 32
    .hword (((index >> 1) & 1) << 15) | ((10 + index % 11) << 10) | ((index * 0x1cb) & 0x3ff)
    .set index, index + 1
    .endr

    # FP32 in the same pattern
x32:
    .word 0x00000000, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x7fa00000, 0xffc00001, 0x00000001
    .word 0x007fffff, 0x00800000, 0x7f7fffff, 0xff7fffff, 0x3f800000, 0xbf800000, 0x3f800001, 0x3eaaaaab
    .set index, 0
    .rept 16
    .word ((index & 1) << 31) | ((100 + index * 3) << 23) | ((index * 0x9e3779) & 0x7fffff)
    .set index, index + 1
    .endr
y32:
    .word 0x80000000, 0x00000000, 0x7f800000, 0x7f800000, 0x3f800000, 0x3f800000, 0x7fc00000, 0x80000001
    .word 0x00800001, 0x807fffff, 0x7f7fffff, 0x7f7fffff, 0x3f800000, 0xbf7fffff, 0x4f000000, 0xcf000001
    .rept 16
    .word (((index >> 1) & 1) << 31) | ((110 + index * 2) << 23) | ((index * 0x3c6ef3) & 0x7fffff)
    .set index, index + 1
    .endr

    # FP64 in the same pattern
x64:
    .dword 0x0000000000000000, 0x8000000000000000, 0x7ff0000000000000, 0xfff0000000000000
    .dword 0x7ff8000000000000, 0x7ff4000000000000, 0x0000000000000001, 0x0010000000000000
    .dword 0x7fefffffffffffff, 0x3ff0000000000000, 0xbff0000000000001, 0x43e0000000000000
    .dword 0xc3e0000000000001, 0x47efffffe0000000, 0x380fffffe0000000, 0x3fd5555555555555
y64:
    .dword 0x8000000000000000, 0x0000000000000000, 0x7ff0000000000000, 0x7ff0000000000000
    .dword 0x3ff0000000000000, 0x3ff0000000000000, 0x8000000000000001, 0x000fffffffffffff
    .dword 0x7fefffffffffffff, 0xbff0000000000000, 0x3ff0000000000001, 0x43f0000000000000
    .dword 0x36a0000000000000, 0xc7efffffe0000001, 0x3810000000000000, 0x4005bf0a8b145769

    # wide sources for narrowing, FP32 then FP64, 256 bytes each
w32:
    .word 0x00000000, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x7fa00000, 0x477fe000, 0x477ff000
    .word 0x33800000, 0x33000000, 0x387fc000, 0x38800000, 0x3f801000, 0x3f802000, 0x3f803000, 0xc77fefff
    .set index, 0
    .rept 48
    .word ((index & 1) << 31) | ((100 + index % 50) << 23) | ((index * 0x9e3779) & 0x7fffff)
    .set index, index + 1
    .endr
w64:
    .dword 0x0000000000000000, 0x8000000000000000, 0x7ff0000000000000, 0x7ff4000000000000
    .dword 0x47efffffe0000000, 0x47effffff0000000, 0x3ff0000010000000, 0x3ff0000030000001
    .dword 0x36a0000000000000, 0x3690000000000000, 0xc1e0000000000000, 0x41dfffffffc00000
    .rept 20
    .dword ((index & 1) << 63) | ((900 + index * 11) << 52) | ((index * 0x9e3779b97f4a7) & 0xfffffffffffff)
    .set index, index + 1
    .endr
    .balign 64
out:
    .zero 6 * 25 * 256 + 2 * 15 * 256 + 8 * 64
    .balign 64
data_end:
