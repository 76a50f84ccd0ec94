# Second-reference access runner

    .equ UART_BASE, 0x10000000
    .equ TEST_DEVICE, 0x100000
    .equ TEST_PASS, 0x5555
    .equ RECORD_END, 0
    .equ RECORD_COPY, 1
    .equ RECORD_PATTERN, 2
    .equ RECORD_ZERO, 3
    .equ PATTERN_TAG, 0xA5

    .option norvc
    .section .text.start, "ax"
    .globl _start
_start:
    la      sp, stack_top
    la      t0, trap_entry
    csrw    mtvec, t0

    # Install the image
    la      a0, image_records
    call    install_image

    # Protect the denied page, open the rest of memory to S-mode
    la      t0, machine_settings
    ld      t1, 16(t0)
    csrw    pmpaddr0, t1
    li      t1, -1
    csrw    pmpaddr1, t1
    ld      t1, 24(t0)
    li      t2, 0x1f00
    or      t1, t1, t2
    csrw    pmpcfg0, t1

    # Translation context
    ld      t1, 8(t0)
    csrw    menvcfg, t1
    ld      t1, 48(t0)
    csrw    henvcfg, t1
    ld      t1, 40(t0)
    csrw    hgatp, t1
    ld      t1, 32(t0)
    csrw    vsatp, t1
    ld      t1, 0(t0)
    csrw    satp, t1
    sfence.vma
    hfence.gvma zero, zero
    hfence.vvma zero, zero
    csrw    medeleg, zero
    csrw    mideleg, zero
    csrw    mie, zero

    # Pick the loops: S or VS accesses, or HLV.D, HLVX.WU and HSV.D from HS-mode
    la      s9, supervisor_execute
    la      s10, supervisor_load
    la      s11, supervisor_store
    ld      t2, 80(t0)
    li      t3, 1
    bne     t2, t3, 1f
    la      s10, hlv_loop
    la      s11, hsv_loop
1:  li      t3, 2
    bne     t2, t3, 2f
    la      s10, hlvx_loop
    la      s11, hsv_loop
2:  li      t1, 0x100
    csrc    hstatus, t1
    ld      t2, 88(t0)
    beqz    t2, 3f
    csrs    hstatus, t1

    # Set the status bits and load the first access
3:  li      t1, 0x1800
    csrc    mstatus, t1
    li      t1, 0x0800
    csrs    mstatus, t1
    ld      t1, 64(t0)
    csrs    mstatus, t1
    ld      t1, 72(t0)
    csrw    vsstatus, t1
    li      s1, 0
    la      s2, access_list
    la      s3, results
    ld      t1, 0(s2)
    beqz    t1, finish
    call    next_access

    # Enter S-mode, or VS-mode through HS-mode when the image asks for V 1
    ld      t2, 56(t0)
    beqz    t2, 4f
    ld      t2, 80(t0)
    bnez    t2, 4f
    la      t1, enter_guest
    csrw    mepc, t1
4:  mret

# QEMU ignores writes to mstatus.MPV, so V 1 is entered with sret and hstatus.SPV instead
enter_guest:
    li      t1, 0x80
    csrs    hstatus, t1
    li      t1, 0x100
    csrs    sstatus, t1
    csrw    sepc, t4
    sret

# Access s1: a0 address, a2 store value, t4 and mepc the loop to run (kind 0 load, 1 store, 2 execute)
next_access:
    slli    t1, s1, 4
    slli    t3, s1, 3
    add     t1, t1, t3
    add     t1, s2, t1
    ld      a0, 8(t1)
    ld      t3, 16(t1)
    ld      a2, 24(t1)
    mv      t4, s10
    beqz    t3, 1f
    mv      t4, s11
    li      t1, 2
    bne     t3, t1, 1f
    mv      t4, s9
1:  csrw    mepc, t4
    ret

# Records: kind, address, count, then count words for a copy
install_image:
    ld      t0, 0(a0)
    ld      t1, 8(a0)
    ld      t2, 16(a0)
    addi    a0, a0, 24
    beqz    t0, 9f
    li      t3, RECORD_COPY
    beq     t0, t3, 1f
    li      t3, RECORD_PATTERN
    beq     t0, t3, 3f
    li      t3, RECORD_ZERO
    beq     t0, t3, 5f
    j       finish_error
1:  beqz    t2, install_image
2:  ld      t3, 0(a0)
    sd      t3, 0(t1)
    addi    a0, a0, 8
    addi    t1, t1, 8
    addi    t2, t2, -1
    bnez    t2, 2b
    j       install_image
3:  slli    t2, t2, 9
    li      t4, PATTERN_TAG
    slli    t4, t4, 56
4:  or      t3, t1, t4
    sd      t3, 0(t1)
    addi    t1, t1, 8
    addi    t2, t2, -1
    bnez    t2, 4b
    j       install_image
5:  slli    t2, t2, 9
6:  sd      zero, 0(t1)
    addi    t1, t1, 8
    addi    t2, t2, -1
    bnez    t2, 6b
    j       install_image
9:  ret

# Every trap of the S-mode loop ends one access: cause, mtval, mtval2, mtinst
    .balign 4
trap_entry:
    slli    t2, s1, 5
    add     t2, s3, t2
    csrr    t1, mtval2
    sd      t1, 16(t2)
    csrr    t1, mtinst
    sd      t1, 24(t2)
    csrr    t0, mcause
    li      t1, 9
    beq     t0, t1, 1f
    li      t1, 10
    beq     t0, t1, 1f
    sd      t0, 0(t2)
    csrr    t1, mtval
    sd      t1, 8(t2)
    j       2f
1:  sd      zero, 0(t2)
    sd      a1, 8(t2)
2:  addi    s1, s1, 1
    ld      t0, 0(s2)
    bgeu    s1, t0, finish
    call    next_access
    mret

# Report every result on the UART and stop the simulator
finish:
    la      a0, banner
    call    put_string
    li      s1, 0
1:  ld      t0, 0(s2)
    bgeu    s1, t0, 2f
    li      a0, 'R'
    call    put_char
    li      s7, 0
4:  li      a0, ' '
    call    put_char
    slli    t2, s1, 5
    add     t2, s3, t2
    add     t2, t2, s7
    ld      a0, 0(t2)
    call    put_hex
    addi    s7, s7, 8
    li      t0, 32
    blt     s7, t0, 4b
    li      a0, '\n'
    call    put_char
    addi    s1, s1, 1
    j       1b

    # Dump the page-table words the walks may have updated
2:  la      s8, dump_list
    ld      s9, 0(s8)
3:  beqz    s9, 5f
    addi    s8, s8, 8
    li      a0, 'M'
    call    put_char
    li      a0, ' '
    call    put_char
    ld      a0, 0(s8)
    call    put_hex
    li      a0, ' '
    call    put_char
    ld      t2, 0(s8)
    ld      a0, 0(t2)
    call    put_hex
    li      a0, '\n'
    call    put_char
    addi    s9, s9, -1
    j       3b
5:  la      a0, trailer
    call    put_string
#ifdef SECONDREF_SPIKE
    la      t0, tohost
    li      t1, 1
    sd      t1, 0(t0)
#else
    li      t0, TEST_DEVICE
    li      t1, TEST_PASS
    sw      t1, 0(t0)
#endif
6:  wfi
    j       6b

finish_error:
    la      a0, bad_record
    call    put_string
    j       5b

put_char:
    li      t5, UART_BASE
1:  lbu     t6, 5(t5)
    andi    t6, t6, 0x20
    beqz    t6, 1b
    sb      a0, 0(t5)
    ret

put_string:
    mv      s4, ra
    mv      s5, a0
1:  lbu     a0, 0(s5)
    beqz    a0, 2f
    call    put_char
    addi    s5, s5, 1
    j       1b
2:  mv      ra, s4
    ret

put_hex:
    mv      s4, ra
    mv      s5, a0
    li      s6, 60
1:  srl     a0, s5, s6
    andi    a0, a0, 15
    li      t0, 10
    blt     a0, t0, 2f
    addi    a0, a0, 'a' - 10
    j       3f
2:  addi    a0, a0, '0'
3:  call    put_char
    addi    s6, s6, -4
    bgez    s6, 1b
    mv      ra, s4
    ret

# The only code that runs in S-mode, identity-mapped executable by the image
    .section .supervisor, "ax"
    .globl supervisor_load
supervisor_load:
    ld      a1, 0(a0)
    ecall
    j       supervisor_load

supervisor_store:
    sd      a2, 0(a0)
    li      a1, 0
    ecall
    j       supervisor_store

# A fetch that translates meets the pattern word, whose low bits make an illegal 16-bit parcel
supervisor_execute:
    jr      a0

# HLV.D, HLVX.WU and HSV.D loops, run in HS-mode with satp Bare
hlv_loop:
    hlv.d   a1, (a0)
    ecall
    j       hlv_loop

hlvx_loop:
    hlvx.wu a1, (a0)
    ecall
    j       hlvx_loop

hsv_loop:
    hsv.d   a2, (a0)
    li      a1, 0
    ecall
    j       hsv_loop

    .section .rodata
banner:
    .asciz "SECONDREF BEGIN\n"
trailer:
    .asciz "SECONDREF END\n"
bad_record:
    .asciz "SECONDREF BAD RECORD\n"

#ifdef SECONDREF_SPIKE
# Spike's host interface finds these two words by name and stops on a write of 1
    .section .data.tohost, "aw"
    .balign 64
    .globl tohost
tohost:
    .dword 0
    .globl fromhost
fromhost:
    .dword 0
#endif

    .section .bss
    .balign 16
    .space 4096
stack_top:
