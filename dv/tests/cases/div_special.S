# Integer multiply, divide and FP divide and square root on special operands

    .option norvc

    # Integer divide, remainder and high multiply at one SEW, 16 element pairs
    .macro idiv_block sew, lmul, load, dividend, divisor, out
    li t1, 16
    vsetvli t0, t1, \sew, \lmul, tu, mu
    la a0, \dividend
    \load v2, (a0)
    la a0, \divisor
    \load v4, (a0)
    vdiv.vv v8, v2, v4
    vdivu.vv v10, v2, v4
    vrem.vv v12, v2, v4
    vremu.vv v14, v2, v4
    vdiv.vx v16, v2, zero
    vremu.vx v18, v2, zero
    li a1, -1
    vdiv.vx v20, v2, a1
    vrem.vx v22, v2, a1
    vmulh.vv v24, v2, v4
    vmulhu.vv v26, v2, v4
    vmulhsu.vv v28, v4, v2
    vmul.vv v30, v2, v4
    la a3, \out
    vs8r.v v8, (a3)
    addi a4, a3, 512
    vs8r.v v16, (a4)
    addi a4, a3, 1024
    vs8r.v v24, (a4)

    # vsmul squares the most negative value in every rounding mode
    csrwi vxrm, 0
    vsmul.vv v8, v2, v2
    csrwi vxrm, 1
    vsmul.vv v10, v2, v4
    csrwi vxrm, 2
    vsmul.vx v12, v4, a1
    csrwi vxrm, 3
    vsmul.vv v14, v4, v2
    csrr t2, vxsat
    csrwi vxsat, 0

    # Multiply-adds with extreme accumulators
    vmv.v.v v16, v2
    vmacc.vv v16, v2, v4
    vmv.v.v v18, v4
    vnmsac.vv v18, v2, v2
    vmv.v.v v20, v2
    vmadd.vx v20, a1, v4
    vmv.v.v v22, v4
    vnmsub.vv v22, v4, v2

    # Masked divide from a nonzero vstart
    la a0, masks
    vlm.v v0, (a0)
    vmv.v.v v24, v4
    csrwi vstart, 3
    vdiv.vv v24, v2, v4, v0.t
    vmv.v.v v26, v2
    vremu.vv v26, v2, v4, v0.t
    vmv.v.v v28, v2
    csrwi vstart, 5
    vdivu.vx v28, v2, zero, v0.t
    vmv.v.i v30, 0
    la a3, \out + 1536
    vs8r.v v8, (a3)
    addi a4, a3, 512
    vs8r.v v16, (a4)
    addi a4, a3, 1024
    vs8r.v v24, (a4)
    .endm

    # Widening multiplies and multiply-adds, destination at 2*SEW
    .macro iwide_block sew, load, dividend, divisor, out
    li t1, 16
    vsetvli t0, t1, \sew, m1, tu, mu
    la a0, \dividend
    \load v2, (a0)
    la a0, \divisor
    \load v4, (a0)
    li a1, -1
    vwmul.vv v8, v2, v4
    vwmulu.vv v10, v2, v4
    vwmulsu.vv v12, v2, v4
    vwmul.vx v14, v2, a1
    vwmulu.vx v16, v4, a1
    vwmulsu.vx v18, v4, a1
    vwmacc.vv v20, v2, v4
    vwmaccu.vv v22, v2, v4
    vwmaccsu.vv v24, v4, v2
    vwmaccus.vx v26, a1, v2
    vwmacc.vx v28, a1, v2
    vwmaccu.vx v30, a1, v4
    la a3, \out
    vs8r.v v8, (a3)
    addi a4, a3, 512
    vs8r.v v16, (a4)
    addi a4, a3, 1024
    vs8r.v v24, (a4)
    .endm

    # FP divide, reverse divide and square root at one SEW and rounding mode
    .macro fdiv_block sew, load, rm, out
    li t1, 16
    vsetvli t0, t1, \sew, m1, tu, mu
    fsrmi \rm
    la a0, fa_\sew
    \load v2, (a0)
    la a0, fb_\sew
    \load v4, (a0)
    vfdiv.vv v8, v2, v4
    vfdiv.vv v9, v4, v2
    vfsqrt.v v10, v2
    vfsqrt.v v11, v4
    vfdiv.vf v12, v2, f1
    vfrdiv.vf v13, v2, f2
    vfrdiv.vf v14, v4, f3
    vfdiv.vf v15, v4, f4
    csrrw t2, fflags, zero
    la a3, \out
    vs8r.v v8, (a3)
    .endm

    # FP scalars for one SEW: +0, -inf, sNaN, and a value that is not NaN-boxed
    .macro fscalars zero, ninf, snan, other
    li t2, \zero
    fmv.d.x f1, t2
    li t2, \ninf
    fmv.d.x f2, t2
    li t2, \snan
    fmv.d.x f3, t2
    li t2, \other
    fmv.d.x f4, t2
    .endm

    .text
    .globl _start
_start:
    la a0, fill
    vl8re8.v v0, (a0)
    vl8re8.v v8, (a0)
    vl8re8.v v16, (a0)
    vl8re8.v v24, (a0)

    # Integer
    idiv_block e8, m1, vle8.v, dvd8, dvs8, out + 0
    idiv_block e16, m1, vle16.v, dvd16, dvs16, out + 3072
    idiv_block e32, m1, vle32.v, dvd32, dvs32, out + 6144
    idiv_block e64, m2, vle64.v, dvd64, dvs64, out + 9216
    iwide_block e8, vle8.v, dvd8, dvs8, out + 12288
    iwide_block e16, vle16.v, dvd16, dvs16, out + 13824
    iwide_block e32, vle32.v, dvd32, dvs32, out + 15360

    # FP16
    fscalars 0xffffffffffff0000, 0xfffffffffffffc00, 0xffffffffffff7d00, 0x00000000ffff3c00
    fdiv_block e16, vle16.v, 0, out + 16896
    fdiv_block e16, vle16.v, 1, out + 17408
    fdiv_block e16, vle16.v, 2, out + 17920
    fdiv_block e16, vle16.v, 3, out + 18432
    fdiv_block e16, vle16.v, 4, out + 18944

    # FP32
    fscalars 0xffffffff00000000, 0xffffffffff800000, 0xffffffff7fa00000, 0x000000003f800000
    fdiv_block e32, vle32.v, 0, out + 19456
    fdiv_block e32, vle32.v, 1, out + 19968
    fdiv_block e32, vle32.v, 2, out + 20480
    fdiv_block e32, vle32.v, 3, out + 20992
    fdiv_block e32, vle32.v, 4, out + 21504

    # FP64
    fscalars 0x0000000000000000, 0xfff0000000000000, 0x7ff4000000000000, 0x3ff0000000000001
    fdiv_block e64, vle64.v, 0, out + 22016
    fdiv_block e64, vle64.v, 1, out + 22528
    fdiv_block e64, vle64.v, 2, out + 23040
    fdiv_block e64, vle64.v, 3, out + 23552
    fdiv_block e64, vle64.v, 4, out + 24064

    # Masked FP divide from a nonzero vstart, and a full-length square root
    la a0, masks + 8
    vlm.v v0, (a0)
    li t1, 16
    vsetvli t0, t1, e32, m1, tu, mu
    la a0, fa_e32
    vle32.v v2, (a0)
    la a0, fb_e32
    vle32.v v4, (a0)
    csrwi vstart, 2
    vfdiv.vv v4, v2, v4, v0.t
    vsetvli t0, zero, e16, m8, ta, ma
    la a0, fill
    vle16.v v16, (a0)
    vfsqrt.v v24, v16
    vfdiv.vv v8, v16, v24
    csrrw t2, fflags, zero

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
    .byte 0xb5, 0x6e, 0xff, 0x00, 0x3c, 0xa5, 0x5a, 0xc3
    .byte 0x7b, 0xde, 0x12, 0x81, 0xf0, 0x0f, 0x99, 0x66

    # Pairs: x/0, min/-1, min/1, 0/0, -1/0, max/-1, min/min, 7/-2, -7/2, 7/3, -7/-3,
    # max/max, 1/-1, min/2, 0x5a/5, 100/0
dvd8:
    .byte 5, 0x80, 0x80, 0, 0xff, 0x7f, 0x80, 7, 0xf9, 7, 0xf9, 0x7f, 1, 0x80, 0x5a, 100
dvs8:
    .byte 0, 0xff, 1, 0, 0, 0xff, 0x80, 0xfe, 2, 3, 0xfd, 0x7f, 0xff, 2, 5, 0
    .balign 8
dvd16:
    .half 5, 0x8000, 0x8000, 0, 0xffff, 0x7fff, 0x8000, 7, 0xfff9, 7, 0xfff9, 0x7fff, 1
    .half 0x8000, 0x5a5a, 100
dvs16:
    .half 0, 0xffff, 1, 0, 0, 0xffff, 0x8000, 0xfffe, 2, 3, 0xfffd, 0x7fff, 0xffff, 2, 5, 0
dvd32:
    .word 5, 0x80000000, 0x80000000, 0, 0xffffffff, 0x7fffffff, 0x80000000, 7, 0xfffffff9
    .word 7, 0xfffffff9, 0x7fffffff, 1, 0x80000000, 0x5a5a5a5a, 100
dvs32:
    .word 0, 0xffffffff, 1, 0, 0, 0xffffffff, 0x80000000, 0xfffffffe, 2, 3, 0xfffffffd
    .word 0x7fffffff, 0xffffffff, 2, 5, 0
dvd64:
    .dword 5, 0x8000000000000000, 0x8000000000000000, 0, -1, 0x7fffffffffffffff
    .dword 0x8000000000000000, 7, -7, 7, -7, 0x7fffffffffffffff, 1, 0x8000000000000000
    .dword 0x5a5a5a5a5a5a5a5a, 100
dvs64:
    .dword 0, -1, 1, 0, 0, -1, 0x8000000000000000, -2, 2, 3, -3, 0x7fffffffffffffff, -1, 2
    .dword 5, 0

    # FP pairs: 0/0, -0/inf, inf/inf, -inf/-0, qNaN/1, sNaN/1, min subnormal/max normal,
    # max subnormal/3, min normal/2, max normal/min subnormal, 1/3, -1/0, 3/-0, 2/qNaN,
    # 4/sNaN, 0.1/-1
fa_e16:
    .half 0x0000, 0x8000, 0x7c00, 0xfc00, 0x7e00, 0x7d00, 0x0001, 0x03ff
    .half 0x0400, 0x7bff, 0x3c00, 0xbc00, 0x4200, 0x4000, 0x4400, 0x2e66
fb_e16:
    .half 0x0000, 0x7c00, 0x7c00, 0x8000, 0x3c00, 0x3c00, 0x7bff, 0x4200
    .half 0x4000, 0x0001, 0x4200, 0x0000, 0x8000, 0x7e00, 0x7d00, 0xbc00
fa_e32:
    .word 0x00000000, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x7fa00000
    .word 0x00000001, 0x007fffff, 0x00800000, 0x7f7fffff, 0x3f800000, 0xbf800000
    .word 0x40400000, 0x40000000, 0x40800000, 0x3dcccccd
fb_e32:
    .word 0x00000000, 0x7f800000, 0x7f800000, 0x80000000, 0x3f800000, 0x3f800000
    .word 0x7f7fffff, 0x40400000, 0x40000000, 0x00000001, 0x40400000, 0x00000000
    .word 0x80000000, 0x7fc00000, 0x7fa00000, 0xbf800000
fa_e64:
    .dword 0x0000000000000000, 0x8000000000000000, 0x7ff0000000000000, 0xfff0000000000000
    .dword 0x7ff8000000000000, 0x7ff4000000000000, 0x0000000000000001, 0x000fffffffffffff
    .dword 0x0010000000000000, 0x7fefffffffffffff, 0x3ff0000000000000, 0xbff0000000000000
    .dword 0x4008000000000000, 0x4000000000000000, 0x4010000000000000, 0x3fb999999999999a
fb_e64:
    .dword 0x0000000000000000, 0x7ff0000000000000, 0x7ff0000000000000, 0x8000000000000000
    .dword 0x3ff0000000000000, 0x3ff0000000000000, 0x7fefffffffffffff, 0x4008000000000000
    .dword 0x4000000000000000, 0x0000000000000001, 0x4008000000000000, 0x0000000000000000
    .dword 0x8000000000000000, 0x7ff8000000000000, 0x7ff4000000000000, 0xbff0000000000000

    .balign 64
fill:
    .set index, 0
    .rept 1024
    .byte ((index * 0x9d + 0x17) ^ (index >> 3)) & 0xff
    .set index, index + 1
    .endr
    .balign 64
out:
    .set index, 0
    .rept 24576 / 8
    .dword 0x5a5a5a5a00000000 | index
    .set index, index + 1
    .endr
    .balign 64
data_end:
