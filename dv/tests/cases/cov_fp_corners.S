# Narrowing FP-to-integer conversions that round up to 2^n, and FP reductions that overflow

    .option norvc

    # Four narrowing conversions of 16 wide elements in one rounding mode, then the flags
    .macro ncvt_mode mode
    fsrmi \mode
    vfncvt.xu.f.w v8, v16
    vfncvt.x.f.w v9, v16
    vfncvt.rtz.xu.f.w v10, v16
    vfncvt.rtz.x.f.w v11, v16
    vs4r.v v8, (s0)
    addi s0, s0, 256
    fsflags t3, zero
    .endm

    # One source table at SEW (the table holds 2 x SEW elements)
    .macro ncvt_block sew, table
    la a0, \table
    vl2re8.v v16, (a0)
    li t1, 16
    vsetvli t0, t1, \sew, m1, tu, mu
    .irp mode, 0, 1, 2, 3, 4
    ncvt_mode \mode
    .endr
    .endm

    # Unordered and ordered sums of vl copies of one value, from a scalar of the same sign
    .macro fred_case sew, lmul, avl, value, scalar
    li t2, \value
    li t1, \avl
    vsetvli t0, t1, \sew, \lmul, tu, mu
    vmv.v.x v16, t2
    li t2, \scalar
    vmv.s.x v24, t2
    vfredusum.vs v8, v16, v24
    vfredosum.vs v9, v16, v24
    vfredusum.vs v10, v16, v24, v0.t
    vfredmax.vs v11, v16, v24
    vs4r.v v8, (s0)
    addi s0, s0, 256
    fsflags t3, zero
    .endm

    .macro fred_mode mode
    fsrmi \mode
    fred_case e64, m8, 64, 0x7fe0000000000000, 0
    fred_case e64, m8, 64, 0xffe0000000000000, 0x8000000000000000
    fred_case e64, m8, 37, 0x7fefffffffffffff, 0x7fe0000000000000
    fred_case e64, m8, 2, 0x7fefffffffffffff, 0
    fred_case e64, m4, 9, 0xffd8000000000000, 0xffd0000000000000
    fred_case e64, m1, 8, 0x7fe8000000000000, 0
    fred_case e32, m8, 128, 0x7f000000, 0
    fred_case e32, m8, 71, 0xff7fffff, 0x80000000
    fred_case e16, m8, 256, 0x7800, 0
    fred_case e16, m8, 133, 0xfbff, 0x8000
    .endm

    .text
    .globl _start
_start:
    la s0, out

    # FP16 to 8 bits, FP32 to 16 bits, FP64 to 32 bits
    ncvt_block e8, cvt_h
    ncvt_block e16, cvt_s
    ncvt_block e32, cvt_d

    # The masked sums see every third element
    la a0, mask_thirds
    vl1re8.v v0, (a0)
    .irp mode, 0, 1, 2, 3, 4
    fred_mode \mode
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

    # Each table: 2^n - 0.5, 2^n - 0.75, 2^n - 0.25, 2^n - 1.5, 2^n, -0.5, -0.75,
    # 2^(n-1) - 0.5, 2^(n-1) - 0.75, -2^(n-1) - 0.5, -2^(n-1) - 0.25, -2^(n-1) + 0.5,
    # 0.5, 1.5, -1, 2^(n-1)
    .balign 64
cvt_h:
    .half 0x5bfc, 0x5bfa, 0x5bfe, 0x5bf4, 0x5c00, 0xb800, 0xba00, 0x57f8
    .half 0x57f4, 0xd804, 0xd802, 0xd7f8, 0x3800, 0x3e00, 0xbc00, 0x5800
    .balign 64
cvt_s:
    .word 0x477fff80, 0x477fff40, 0x477fffc0, 0x477ffe80, 0x47800000, 0xbf000000
    .word 0xbf400000, 0x46ffff00, 0x46fffe80, 0xc7000080, 0xc7000040, 0xc6ffff00
    .word 0x3f000000, 0x3fc00000, 0xbf800000, 0x47000000
    .balign 64
cvt_d:
    .dword 0x41effffffff00000, 0x41efffffffe80000, 0x41effffffff80000, 0x41efffffffd00000
    .dword 0x41f0000000000000, 0xbfe0000000000000, 0xbfe8000000000000, 0x41dfffffffe00000
    .dword 0x41dfffffffd00000, 0xc1e0000000100000, 0xc1e0000000080000, 0xc1dfffffffe00000
    .dword 0x3fe0000000000000, 0x3ff8000000000000, 0xbff0000000000000, 0x41e0000000000000

    .balign 64
mask_thirds:
    .rept 21
    .byte 0x49, 0x92, 0x24
    .endr
    .byte 0x49

    .balign 64
out:
    .set index, 0
    .rept 16640 / 8
    .dword 0x5a5a5a5a00000000 | index
    .set index, index + 1
    .endr
    .balign 64
data_end:
