# vle, vfmacc and vse at SEW 32 and 64, LMUL 1 and 8

    .option norvc
    .text
    .globl _start
_start:
    # e32 m1, full and short vl
    vsetivli t0, 16, e32, m1, ta, ma
    la a0, a32
    vle32.v v1, (a0)
    la a0, b32
    vle32.v v2, (a0)
    la a0, c32
    vle32.v v3, (a0)
    vfmacc.vv v3, v1, v2
    la a0, out32_m1
    vse32.v v3, (a0)
    vsetivli t0, 11, e32, m1, tu, mu
    vfmacc.vv v3, v2, v2
    addi a0, a0, 64
    vse32.v v3, (a0)

    # e32 m8, chain of dependent vfmacc
    li t1, 128
    vsetvli t0, t1, e32, m8, ta, ma
    la a0, a32
    vle32.v v8, (a0)
    la a0, b32
    vle32.v v16, (a0)
    la a0, c32
    vle32.v v24, (a0)
    vfmacc.vv v24, v8, v16
    vfmacc.vv v24, v8, v16
    vfmacc.vv v24, v16, v8
    vfmacc.vv v24, v8, v24
    la a0, out32_m8
    vse32.v v24, (a0)

    # e32 m8, short vl leaves the tail of v24
    li t1, 93
    vsetvli t0, t1, e32, m8, tu, mu
    vfmacc.vv v24, v16, v16
    addi a0, a0, 512
    vse32.v v24, (a0)

    # e64 m1
    vsetivli t0, 8, e64, m1, ta, ma
    la a0, a64
    vle64.v v4, (a0)
    la a0, b64
    vle64.v v5, (a0)
    la a0, c64
    vle64.v v6, (a0)
    vfmacc.vv v6, v4, v5
    la a0, out64_m1
    vse64.v v6, (a0)

    # e64 m8
    li t1, 64
    vsetvli t0, t1, e64, m8, ta, ma
    la a0, a64
    vle64.v v8, (a0)
    la a0, b64
    vle64.v v16, (a0)
    la a0, c64
    vle64.v v24, (a0)
    vfmacc.vv v24, v8, v16
    vfmacc.vv v24, v16, v8
    la a0, out64_m8
    vse64.v v24, (a0)

    # vfmacc.vf with NaN-boxed FP32, FP64 and a scalar that is not boxed
    li t1, 0x3fb504f3
    fmv.w.x fa0, t1
    li t1, 0xc00921fb54442d18
    fmv.d.x fa1, t1
    li t1, 128
    vsetvli t0, t1, e32, m8, ta, ma
    vfmacc.vf v8, fa0, v16
    vsetvli t0, t1, e64, m8, ta, ma
    vfmacc.vf v16, fa1, v24
    vsetivli t0, 16, e32, m1, ta, ma
    vfmacc.vf v1, fa1, v2
    la a0, out_vf
    vsetvli t0, t1, e32, m8, ta, ma
    vse32.v v8, (a0)
    addi a0, a0, 512
    vsetvli t0, t1, e64, m8, ta, ma
    vse64.v v16, (a0)
    addi a0, a0, 512
    vs1r.v v1, (a0)

    # round down, then collect flags
    fsrmi 2
    li t1, 128
    vsetvli t0, t1, e32, m8, ta, ma
    vfmacc.vv v8, v16, v24
    addi a0, a0, 64
    vse32.v v8, (a0)
    fsrmi 0
    frflags t2
    la a0, flags
    sd t2, 0(a0)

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

    # FP32 values of both signs between 2^-4 and 2^4
a32:
    .set index, 0
    .rept 128
    .word ((index & 1) << 31) | ((123 + index % 9) << 23) | ((index * 0x9e3779) & 0x7fffff)
    .set index, index + 1
    .endr
b32:
    .rept 128
    .word (((index >> 1) & 1) << 31) | ((124 + index % 7) << 23) | ((index * 0x3c6ef3) & 0x7fffff)
    .set index, index + 1
    .endr
c32:
    .rept 128
    .word (((index >> 2) & 1) << 31) | ((125 + index % 5) << 23) | ((index * 0x1b873593) & 0x7fffff)
    .set index, index + 1
    .endr

    # FP64 values of both signs between 2^-8 and 2^8
a64:
    .rept 64
    .dword ((index & 1) << 63) | ((1015 + index % 17) << 52) | ((index * 0x9e3779b97f4a7) & 0xfffffffffffff)
    .set index, index + 1
    .endr
b64:
    .rept 64
    .dword (((index >> 1) & 1) << 63) | ((1019 + index % 11) << 52) | ((index * 0x85ebca6b3f1d) & 0xfffffffffffff)
    .set index, index + 1
    .endr
c64:
    .rept 64
    .dword (((index >> 2) & 1) << 63) | ((1020 + index % 13) << 52) | ((index * 0xc2b2ae3d27d4f) & 0xfffffffffffff)
    .set index, index + 1
    .endr

out32_m1:
    .zero 128
out32_m8:
    .zero 1024
out64_m1:
    .zero 64
out64_m8:
    .zero 512
out_vf:
    .zero 512 + 512 + 64 + 512
flags:
    .zero 8
    .balign 64
data_end:
