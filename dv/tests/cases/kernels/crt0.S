# Kernel start-up and exit

    .section .text.start, "ax"
    .globl _start
_start:
    # Set the global pointer without relaxation
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop

    # Run the kernel on the stack that the loader set up
    call    main

    # Exit through the Linux exit call
    li      a7, 93
    .globl  kernel_exit
kernel_exit:
    ecall
1:  j       1b

    .text
    # Byte copy and fill, for calls that the compiler emits
    .globl memcpy
memcpy:
    mv      t0, a0
    beqz    a2, 2f
1:  lbu     t1, 0(a1)
    sb      t1, 0(t0)
    addi    a1, a1, 1
    addi    t0, t0, 1
    addi    a2, a2, -1
    bnez    a2, 1b
2:  ret

    .globl memset
memset:
    mv      t0, a0
    beqz    a2, 2f
1:  sb      a1, 0(t0)
    addi    t0, t0, 1
    addi    a2, a2, -1
    bnez    a2, 1b
2:  ret
