# long vle32/vse32 copy at LMUL 8 for the copy bandwidth target

    .option norvc
    .text
    .globl _start
_start:
    # 16 KB, both aligned
    la a0, src
    la a1, dst
    li a2, 4096
    call copy_m8

    # 16 KB, source 4 bytes past a beat edge
    la a0, src + 4
    la a1, dst
    li a2, 4095
    call copy_m8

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
    slli t1, t0, 2
    add a0, a0, t1
    sub a2, a2, t0
    vse32.v v8, (a1)
    add a1, a1, t1
    bnez a2, copy_m8
    ret

    .data
    .balign 64
data_begin:
src:
    .set index, 0
    .rept 4096 + 16
    .word (index * 0x01000193 + 0x811c9dc5) & 0xffffffff
    .set index, index + 1
    .endr
dst:
    .zero 16384
    .balign 64
data_end:
