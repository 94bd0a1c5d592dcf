	.file	"cbr_flash_model.c"
	.text
	.type	mix64, @function
mix64:
.LFB11:
	.cfi_startproc
	movabsq	$-7046029254386353131, %rax
	addq	%rdi, %rax
	movq	%rax, %rdi
	shrq	$30, %rdi
	xorq	%rax, %rdi
	movabsq	$-4658895280553007687, %rax
	imulq	%rax, %rdi
	movq	%rdi, %rdx
	shrq	$27, %rdx
	xorq	%rdi, %rdx
	movabsq	$-7723592293110705685, %rax
	imulq	%rax, %rdx
	movq	%rdx, %rax
	shrq	$31, %rax
	xorq	%rdx, %rax
	ret
	.cfi_endproc
.LFE11:
	.size	mix64, .-mix64
	.type	cell_hash, @function
cell_hash:
.LFB12:
	.cfi_startproc
	movslq	%r8d, %r8
	salq	$8, %r8
	movslq	%r9d, %r9
	xorq	%r9, %r8
	movslq	%ecx, %rcx
	salq	$16, %rcx
	xorq	%rcx, %r8
	movslq	%edx, %rdx
	salq	$28, %rdx
	xorq	%rdx, %r8
	salq	$44, %rsi
	xorq	%rsi, %r8
	salq	$60, %rdi
	xorq	%r8, %rdi
	call	mix64
	xorq	model_seed(%rip), %rax
	movq	%rax, %rdi
	call	mix64
	ret
	.cfi_endproc
.LFE12:
	.size	cell_hash, .-cell_hash
	.type	line_find, @function
line_find:
.LFB20:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	movq	table_size(%rip), %rbp
	testq	%rbp, %rbp
	je	.L6
	sall	$10, %esi
	movl	%esi, %ebx
	orl	%edx, %ebx
	sall	$20, %edi
	orl	%edi, %ebx
	movl	%ebx, %edi
	call	mix64
	leaq	-1(%rbp), %rsi
	andq	%rsi, %rax
	movq	%rax, %rcx
	movq	table(%rip), %rdi
	imulq	$1248, %rax, %rdx
	leaq	(%rdi,%rdx), %rax
	cmpl	$0, 4(%rax)
	je	.L7
.L5:
	cmpl	%ebx, (%rax)
	je	.L3
	addq	$1, %rcx
	andq	%rsi, %rcx
	imulq	$1248, %rcx, %rax
	addq	%rdi, %rax
	cmpl	$0, 4(%rax)
	jne	.L5
	movl	$0, %eax
.L3:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L6:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L3
.L7:
	movl	$0, %eax
	jmp	.L3
	.cfi_endproc
.LFE20:
	.size	line_find, .-line_find
	.type	valid_cell, @function
valid_cell:
.LFB22:
	.cfi_startproc
	cmpl	$1, %edi
	ja	.L12
	cmpl	$265, %esi
	ja	.L12
	movl	$0, %eax
	cmpl	$511, %edx
	ja	.L10
	cmpl	$136, %ecx
	setbe	%al
	movzbl	%al, %eax
	ret
.L12:
	movl	$0, %eax
.L10:
	ret
	.cfi_endproc
.LFE22:
	.size	valid_cell, .-valid_cell
	.type	temperature_term, @function
temperature_term:
.LFB24:
	.cfi_startproc
	movsd	8+temperature(%rip), %xmm1
	comisd	24+temperature(%rip), %xmm0
	jnb	.L17
	movsd	16+temperature(%rip), %xmm1
.L17:
	pxor	%xmm0, %xmm0
	cvtsi2sdl	32+temperature(%rip), %xmm0
	subsd	temperature(%rip), %xmm0
	mulsd	%xmm1, %xmm0
	ret
	.cfi_endproc
.LFE24:
	.size	temperature_term, .-temperature_term
	.type	noise_next, @function
noise_next:
.LFB27:
	.cfi_startproc
	movq	noise_state(%rip), %rdx
	movq	%rdx, %rax
	salq	$13, %rax
	xorq	%rdx, %rax
	movq	%rax, %rdx
	shrq	$7, %rdx
	xorq	%rax, %rdx
	movq	%rdx, %rax
	salq	$17, %rax
	xorq	%rdx, %rax
	movq	%rax, noise_state(%rip)
	ret
	.cfi_endproc
.LFE27:
	.size	noise_next, .-noise_next
	.type	cell_gauss, @function
cell_gauss:
.LFB14:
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
	subq	$16, %rsp
	.cfi_def_cfa_offset 64
	movl	%edi, %ebx
	movl	%esi, %ebp
	movl	%edx, %r12d
	movl	%ecx, %r13d
	movl	%r8d, %r14d
	movl	$0, %r9d
	call	cell_hash
	shrq	$11, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	addsd	.LC0(%rip), %xmm0
	mulsd	.LC1(%rip), %xmm0
	movsd	%xmm0, 8(%rsp)
	movl	$1, %r9d
	movl	%r14d, %r8d
	movl	%r13d, %ecx
	movl	%r12d, %edx
	movl	%ebp, %esi
	movl	%ebx, %edi
	call	cell_hash
	shrq	$11, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	addsd	.LC0(%rip), %xmm0
	movapd	%xmm0, %xmm2
	mulsd	.LC1(%rip), %xmm2
	movq	%xmm2, %rbx
	movsd	8(%rsp), %xmm0
	call	log@PLT
	mulsd	.LC2(%rip), %xmm0
	pxor	%xmm1, %xmm1
	ucomisd	%xmm0, %xmm1
	ja	.L30
	sqrtsd	%xmm0, %xmm0
	movsd	%xmm0, 8(%rsp)
.L28:
	movq	%rbx, %xmm0
	mulsd	.LC4(%rip), %xmm0
	call	cos@PLT
	mulsd	8(%rsp), %xmm0
	addq	$16, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 48
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	po