# Entry of the replay programs: our own stack, then exit with main's result
        .section .text.start
        .globl _start
_start:
        la      sp, stack_top
        call    main
        li      a7, 93
        ecall
1:      j       1b

        .bss
        .balign 16
        .space  16384
stack_top:
