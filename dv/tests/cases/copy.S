# vle32/vse32 copy loops over aligned and unaligned buffers

    .option norvc
    .text
    .globl _start
_start:
    # aligned to aligned, 4 KB, LMUL 8
    la a0, src
    la a1, dst_a
    li a2, 1024
    call copy_m8

    # source off by 4 bytes, odd length
    la a0, src + 4
    la a1, dst_b
    li a2, 1003
    call copy_m8

    # destination off by 12 bytes
    la a0, src
    la a1, dst_c + 12
    li a2, 1000
    call copy_m8

    # both off, two registers groups in flight per iteration
    la a0, src + 36
    la a1, dst_d + 20
    li a2, 1013
    call copy_m8x2

    # LMUL 1 with tail undisturbed, last iteration short
    la a0, src + 8
    la a1, dst_e
    li a2, 77
    call copy_m1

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

copy_m8:
    vsetvli t0, a2, e32, m8, ta, ma
    vle32.v v8, (a0)
    vse32.v v8, (a1)
    slli t1, t0, 2
    add a0, a0, t1
    add a1, a1, t1
    sub a2, a2, t0
    bnez a2, copy_m8
    ret

copy_m8x2:
    vsetvli t0, a2, e32, m8, ta, ma
    vle32.v v16, (a0)
    slli t1, t0, 2
    add a0, a0, t1
    sub a2, a2, t0
    vsetvli t2, a2, e32, m8, ta, ma
    vle32.v v24, (a0)
    vsetvli zero, t0, e32, m8, ta, ma
    vse32.v v16, (a1)
    add a1, a1, t1
    slli t3, t2, 2
    add a0, a0, t3
    sub a2, a2, t2
    vsetvli zero, t2, e32, m8, ta, ma
    vse32.v v24, (a1)
    add a1, a1, t3
    bnez a2, copy_m8x2
    ret

copy_m1:
    vsetvli t0, a2, e32, m1, tu, mu
    vle32.v v1, (a0)
    vse32.v v1, (a1)
    slli t1, t0, 2
    add a0, a0, t1
    add a1, a1, t1
    sub a2, a2, t0
    bnez a2, copy_m1
    ret

    .data
    .balign 64
data_begin:
src:
    .set index, 0
    .rept 1040
    .word (index * 0x01000193 + 0x811c9dc5) & 0xffffffff
    .set index, index + 1
    .endr
dst_a:
    .zero 4096 + 64
dst_b:
    .zero 4096 + 64
dst_c:
    .zero 4096 + 64
dst_d:
    .zero 4096 + 64
dst_e:
    .zero 512
    .balign 64
data_end:
