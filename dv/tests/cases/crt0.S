# Program entry for the freestanding test cases

    .section .text.start
    .globl _start
_start:
    # Run on the program's own stack so every access falls in its image
    la      sp, case_stack_top
    call    main

    # Exit through the Linux exit call, a0 holds main's result
    li      a7, 93
    ecall
1:  j       1b

    .section .bss
    .balign 64
case_stack:
    .space  8192
case_stack_top:
