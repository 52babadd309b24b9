	.file	"skh_regs_dpi.c"
	.text
	.type	add, @function
add:
.LFB0:
	.cfi_startproc
	movl	reg_count(%rip), %eax
	cmpl	$255, %eax
	jg	.L2
	movslq	%eax, %r8
	salq	$4, %r8
	leaq	regs(%rip), %rcx
	addq	%r8, %rcx
	movq	%rdi, (%rcx)
	movl	%esi, 8(%rcx)
	movl	%edx, 12(%rcx)
.L2:
	addl	$1, %eax
	movl	%eax, reg_count(%rip)
	ret
	.cfi_endproc
.LFE0:
	.size	add, .-add
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC0:
	.string	"ID"
.LC1:
	.string	"BUILD"
.LC2:
	.string	"TOKEN_THRESHOLD"
.LC3:
	.string	"SNOOP_LIMIT"
.LC4:
	.string	"GRANT_TIMEOUT"
.LC5:
	.string	"TOKEN_STATUS"
.LC6:
	.string	"ERR_STATUS"
.LC7:
	.string	"ERR_ADDR_LO"
.LC8:
	.string	"ERR_ADDR_HI"
.LC9:
	.string	"IRQ_ENABLE"
.LC10:
	.string	"ERR_INFO"
.LC11:
	.string	"CORE_QUOTA"
.LC12:
	.string	"CORE_WEIGHT"
.LC13:
	.string	"PART_MAP"
.LC14:
	.string	"PART_MASK"
.LC15:
	.string	"PART_QUOTA"
.LC16:
	.string	"COUNT"
	.text
	.type	fill, @function
fill:
.LFB1:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movl	reg_count(%rip), %ebx
	testl	%ebx, %ebx
	je	.L15
.L3:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
.L15:
	.cfi_restore_state
	movl	$0, %edx
	movl	$-1, %esi
	leaq	.LC0(%rip), %rdi
	call	add
	movl	$4, %edx
	movl	$-1, %esi
	leaq	.LC1(%rip), %rdi
	call	add
	movl	$8, %edx
	movl	$-1, %esi
	leaq	.LC2(%rip), %rdi
	call	add
	movl	$12, %edx
	movl	$-1, %esi
	leaq	.LC3(%rip), %rdi
	call	add
	movl	$16, %edx
	movl	$-1, %esi
	leaq	.LC4(%rip), %rdi
	call	add
	movl	$20, %edx
	movl	$-1, %esi
	leaq	.LC5(%rip), %rdi
	call	add
	movl	$24, %edx
	movl	$-1, %esi
	leaq	.LC6(%rip), %rdi
	call	add
	movl	$28, %edx
	movl	$-1, %esi
	leaq	.LC7(%rip), %rdi
	call	add
	movl	$32, %edx
	movl	$-1, %esi
	leaq	.LC8(%rip), %rdi
	call	add
	movl	$36, %edx
	movl	$-1, %esi
	leaq	.LC9(%rip), %rdi
	call	add
	movl	$40, %edx
	movl	$-1, %esi
	leaq	.LC10(%rip), %rdi
	call	add
	movl	%ebx, %ebp
	movl	$64, %r12d
	leaq	.LC11(%rip), %r13
.L5:
	movl	%r12d, %edx
	movl	%ebp, %esi
	movq	%r13, %rdi
	call	add
	addl	$1, %ebp
	addl	$4, %r12d
	cmpl	$8, %ebp
	jne	.L5
	movl	%ebx, %ebp
	movl	$96, %r12d
	leaq	.LC12(%rip), %r13
.L6:
	movl	%r12d, %edx
	movl	%ebp, %esi
	movq	%r13, %rdi
	call	add
	addl	$1, %ebp
	addl	$4, %r12d
	cmpl	$8, %ebp
	jne	.L6
	movl	$128, %ebp
	leaq	.LC13(%rip), %r12
.L7:
	movl	%ebp, %edx
	movl	%ebx, %esi
	movq	%r12, %rdi
	call	add
	addl	$1, %ebx
	addl	$4, %ebp
	cmpl	$8, %ebx
	jne	.L7
	movl	$192, %edx
	movl	$0, %esi
	leaq	.LC14(%rip), %rbx
	movq	%rbx, %rdi
	call	add
	movl	$200, %edx
	movl	$1, %esi
	movq	%rbx, %rdi
	call	add
	movl	$208, %edx
	movl	$2, %esi
	movq	%rbx, %rdi
	call	add
	movl	$216, %edx
	movl	$3, %esi
	movq	%rbx, %rdi
	call	add
	movl	$196, %edx
	movl	$0, %esi
	leaq	.LC15(%rip), %rbx
	movq	%rbx, %rdi
	call	add
	movl	$204, %edx
	movl	$1, %esi
	movq	%rbx, %rdi
	call	add
	movl	$212, %edx
	movl	$2, %esi
	movq	%rbx, %rdi
	call	add
	movl	$220, %edx
	movl	$3, %esi
	movq	%rbx, %rdi
	call	add
	movl	$16, %r12d
	movl	$1024, %r14d
	leaq	.LC16(%rip), %r13
.L8:
	leal	-16(%r12), %ebx
	movl	%r14d, %ebp
.L9:
	movl	%ebp, %edx
	movl	%ebx, %esi
	movq	%r13, %rdi
	call	add
	addl	$1, %ebx
	addl	$4, %ebp
	cmpl	%ebx, %r12d
	jne	.L9
	addl	$64, %r14d
	addl	$16, %r12d
	cmpl	$144, %r12d
	jne	.L8
	jmp	.L3
	.cfi_endproc
.LFE1:
	.size	fill, .-fill
	.globl	skh_regs_count
	.type	skh_regs_count, @function
skh_regs_count:
.LFB2:
	.cfi_startproc
	call	fill
	movl	reg_count(%rip), %eax
	cmpl	$256, %eax
	jg	.L18
.L16:
	ret
.L18:
	movl	$-1, %eax
	jmp	.L16
	.cfi_endproc
.LFE2:
	.size	skh_regs_count, .-skh_regs_count
	.section	.rodata.str1.1
.LC17:
	.string	""
	.text
	.globl	skh_regs_name
	.type	skh_regs_name, @function
skh_regs_name:
.LFB3:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	call	fill
	leaq	.LC1