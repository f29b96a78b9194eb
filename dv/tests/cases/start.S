#define STR1(x) #x
#define STR(x) STR1(x)

    .section .text.start
    .globl _start
_start:
    la sp, stack_top
    la t0, trap_entry
    csrw mtvec, t0

    # vector unit on, every address open to S mode through pmp entry 0
    li t0, 0x200
    csrs mstatus, t0
    li t0, -1
    csrw pmpaddr0, t0
    li t0, 0x1f
    csrw pmpcfg0, t0
    call main
1:  j 1b

# enter_op(base, vd image, v0 image, privilege): runs the op in the given mode and returns after it
    .text
    .globl enter_op
enter_op:
    la t0, op_save
    sd ra, 0(t0)
    sd sp, 8(t0)
    li t1, 0x1800
    csrc mstatus, t1
    slli t2, a3, 11
    csrs mstatus, t2
    la t1, run_op
    csrw mepc, t1
    mret

run_op:
    li t0, AVL
    vsetvli t1, t0, VTYPE
    la t2, vl_before
    sd t1, 0(t2)
    vl8re8.v v8, (a1)
    vl1re8.v v0, (a2)
    li t0, VSTART
    csrw vstart, t0
#if MASKED
    INSN v8, (a0), v0.t
#else
    INSN v8, (a0)
#endif
    ecall

op_return:
    la t0, op_save
    ld ra, 0(t0)
    ld sp, 8(t0)
    ret

# an ecall ends the op; any other trap is the op's fault, recorded and stepped over
    .balign 4
trap_entry:
    csrw mscratch, t0
    la t0, trap_regs
    sd t1, 0(t0)
    csrr t1, mcause
    li t0, 9
    beq t1, t0, op_done
    li t0, 11
    beq t1, t0, op_done

    la t0, trap_info
    sd t1, 0(t0)
    csrr t1, mtval
    sd t1, 8(t0)
    csrr t1, vstart
    sd t1, 16(t0)
    csrr t1, vl
    sd t1, 24(t0)
    ld t1, 32(t0)
    addi t1, t1, 1
    sd t1, 32(t0)
    csrw vstart, zero
    csrr t1, mepc
    addi t1, t1, 4
    csrw mepc, t1
    j trap_out

op_done:
    li t0, 0x1800
    csrs mstatus, t0
    la t0, op_return
    csrw mepc, t0

trap_out:
    la t0, trap_regs
    ld t1, 0(t0)
    csrr t0, mscratch
    mret

    .data
    .balign 8
op_save: .dword 0, 0
trap_regs: .dword 0
    .globl trap_info, vl_before
trap_info: .dword 0, 0, 0, 0, 0
vl_before: .dword 0
