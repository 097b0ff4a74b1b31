# dependent vfmacc.vv chain at LMUL 8 and SEW 32 for the FMA rate target

    .option norvc
    .text
    .globl _start
_start:
    li t1, 128
    vsetvli t0, t1, e32, m8, ta, ma
    la a0, a32
    vle32.v v8, (a0)
    la a0, b32
    vle32.v v16, (a0)
    la a0, out
    vle32.v v24, (a0)

    # 64 dependent instructions, each 128 FMAs
    .rept 64
    vfmacc.vv v24, v8, v16
    .endr

    vse32.v v24, (a0)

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
    # small values so that 64 accumulations stay normal
a32:
    .set index, 0
    .rept 128
    .word ((index & 1) << 31) | ((118 + index % 8) << 23) | ((index * 0x9e3779) & 0x7fffff)
    .set index, index + 1
    .endr
b32:
    .rept 128
    .word (((index >> 1) & 1) << 31) | ((120 + index % 6) << 23) | ((index * 0x3c6ef3) & 0x7fffff)
    .set index, index + 1
    .endr
out:
    .zero 512
    .balign 64
data_end:
