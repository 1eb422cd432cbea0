# Loads and stores with hand-worked addresses and values

    .section .text.start
    .globl _start
_start:
    la      s0, known_data

    # Read each width with both signs
    ld      a1, 0(s0)
    lw      a2, 8(s0)
    lwu     a3, 8(s0)
    lh      a4, 12(s0)
    lhu     a5, 12(s0)
    lb      a6, 14(s0)
    lbu     a7, 14(s0)

    # Store and read back across aligned doublewords
    sd      a1, 16(s0)
    sw      a2, 30(s0)
    ld      t0, 24(s0)
    lw      t1, 30(s0)
    ld      t4, 32(s0)
    sh      a4, 39(s0)
    lhu     t2, 39(s0)
    sb      a6, 41(s0)
    lb      t3, 41(s0)
    ld      t5, 40(s0)

    li      a0, 0
    li      a7, 93
    ecall

    .section .data
    .balign 64
known_data:
    .dword  0x1122334455667788
    .word   0x80000001
    .half   0x8002
    .byte   0x83, 0x00
    .space  48
