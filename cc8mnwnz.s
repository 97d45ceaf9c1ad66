	.file	"pd_timing_model.c"
	.text
	.type	agg_add, @function
agg_add:
.LFB33:
	.cfi_startproc
	cmpl	$0, (%rsi)
	je	.L2
	cmpl	$0, (%rdi)
	je	.L3
	movq	8(%rsi), %rax
	cmpq	%rax, 16(%rdi)
	jnb	.L1
.L3:
	movl	$1, (%rdi)
	movdqu	(%rsi), %xmm0
	movups	%xmm0, 8(%rdi)
	movq	16(%rsi), %rax
	movq	%rax, 24(%rdi)
	movl	%ecx, 32(%rdi)
	movl	%r8d, 36(%rdi)
	ret
.L2:
	movl	$1, 40(%rdi)
	cmpq	%rdx, 48(%rdi)
	jge	.L1
	movq	%rdx, 48(%rdi)
.L1:
	ret
	.cfi_endproc
.LFE33:
	.size	agg_add, .-agg_add
	.type	agg_status, @function
agg_status:
.LFB35:
	.cfi_startproc
	cmpl	$0, (%rdi)
	je	.L6
	movl	$2, %eax
	cmpl	$0, 40(%rdi)
	je	.L5
	movq	16(%rdi), %rax
	cmpq	%rax, 48(%rdi)
	setl	%al
	movzbl	%al, %eax
	addl	$1, %eax
	ret
.L6:
	cmpl	$0, 40(%rdi)
	setne	%al
	movzbl	%al, %eax
.L5:
	ret
	.cfi_endproc
.LFE35:
	.size	agg_status, .-agg_status
	.type	set_skip, @function
set_skip:
.LFB36:
	.cfi_startproc
	movq	336(%rdi), %rax
	btq	%rdx, %rax
	jnc	.L10
	movslq	%edx, %rdx
	leaq	0(,%rdx,8), %rax
	subq	%rdx, %rax
	movl	$1, (%rsi,%rax,8)
.L10:
	ret
	.cfi_endproc
.LFE36:
	.size	set_skip, .-set_skip
	.type	covered, @function
covered:
.LFB40:
	.cfi_startproc
	movl	%ecx, %r10d
	cmpl	$13, %esi
	ja	.L16
	movl	$1, %edi
	movl	%esi, %ecx
	salq	%cl, %rdi
	movl	$1, %eax
	testl	$8848, %edi
	jne	.L12
	testl	$1312, %edi
	jne	.L14
	cmpl	$6, %esi
	je	.L15
	movl	$0, %eax
	ret
.L14:
	cmpl	%r10d, %r9d
	sete	%al
	movzbl	%al, %eax
	ret
.L15:
	cmpl	%edx, %r8d
	sete	%dl
	cmpl	%r10d, %r9d
	sete	%al
	movzbl	%al, %eax
	andl	%edx, %eax
	ret
.L16:
	movl	$0, %eax
.L12:
	ret
	.cfi_endproc
.LFE40:
	.size	covered, .-covered
	.type	refresh_done, @function
refresh_done:
.LFB47:
	.cfi_startproc
	movq	240(%rdi), %rax
	cmpl	$0, 548(%rsi)
	jne	.L19
	movl	$1, 548(%rsi)
	movq	224(%rdi), %rcx
	leaq	-1(%rcx), %r8
	cmpq	$126, %r8
	jbe	.L26
	movq	$-1, %r8
	testq	%rcx, %rcx
	jle	.L21
	jmp	.L20
.L26:
	movl	$128, %ecx
.L20:
	addq	8(%rdx), %rcx
	movq	%rcx, %r8
.L21:
	movq	%r8, 552(%rsi)
	negq	%rax
	movq	%rax, 560(%rsi)
	movl	$0, 568(%rsi)
	movq	232(%rdi), %rax
	movq	%rax, 576(%rsi)
	movl	$0, 584(%rsi)
.L22:
	movdqu	(%rdx), %xmm0
	movups	%xmm0, 592(%rsi)
	movq	16(%rdx), %rax
	movq	%rax, 608(%rsi)
	ret
.L19:
	cmpl	$0, 584(%rsi)
	je	.L23
	movq	576(%rsi), %rcx
.L24:
	movq	%rcx, 576(%rsi)
	movl	$0, 584(%rsi)
	movq	560(%rsi), %rcx
	subq	$1, %rcx
	negq	%rax
	cmpq	%rax, %rcx
	jl	.L25
	movq	%rcx, 560(%rsi)
	jmp	.L22
.L23:
	movq	576(%rsi), %rcx
	subq	$1, %rcx
	jmp	.L24
.L25:
	movq	%rax, 560(%rsi)
	movl	$1, 568(%rsi)
	jmp	.L22
	.cfi_endproc
.LFE47:
	.size	refresh_done, .-refresh_done
	.type	raa_lower, @function
raa_lower:
.LFB51:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$16, %rsp
	.cfi_def_cfa_offset 72
	movl	%edx, (%rsp)
	movl	%ecx, 4(%rsp)
	cmpl	$0, 12(%rdi)
	jle	.L28
	movq	%rdi, %r12
	movl	%r8d, %r14d
	movq	%r9, %r15
	movl	$0, %r13d
	jmp	.L30
.L31:
	addl	$1, %ebx
	addq	$120, %rbp
	cmpl	%ebx, 16(%r12)
	jle	.L41
.L33:
	movl	%ebx, %r9d
	movl	%r13d, %r8d
	movl	%r14d, %ecx
	movl	4(%rsp), %edx
	movl	(%rsp), %esi
	movq	%r12, %rdi
	call	covered
	testl	%eax, %eax
	je	.L31
	movq	1408(%rbp), %rdx
	movq	%rdx, %rax
	subq	%r15, %rax
	cmpq	%r15, %rdx
	movl	$0, %ecx
	cmovle	%rcx, %rax
	movq	%rax, 1408(%rbp)
	jmp	.L31
.L41:
	movq	8(%rsp), %rsi
.L34:
	addl	$1, %r13d
	addq	$480, %rsi
	cmpl	%r13d, 12(%r12)
	jle	.L28
.L30:
	movq	%rsi, %rbp
	movl	$0, %ebx
	cmpl	$0, 16(%r12)
	jle	.L34
	movq	%rsi, 8(%rsp)
	jmp	.L33
.L28:
	addq	$16, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE51:
	.size	raa_lower, .-raa_lower
	.type	pair_less, @function
pair_less:
.LFB65:
	.cfi_startproc
	movq	%rsi, %rax
	movq	24(%rdi), %rcx
	movq	24(%rsi), %rdx
	cmpq	%rdx, %rcx
	je	.L43
	setl	%al
	movzbl	%al, %eax
	ret
.L43:
	movl	(%rdi), %ecx
	sall	$12, %ecx
	movl	4(%rdi), %edx
	sall	$9, %edx
	orl	%edx, %ecx
	orl	16(%rdi), %ecx
	movl	8(%rdi), %edx
	sall	$5, %edx
	orl	%edx, %ecx
	movl	12(%rdi), %edx
	sall	$2, %edx
	orl	%edx, %ecx
	movl	(%rsi), %edx
	sall	$12, %edx
	movl	4(%rsi), %esi
	sall	$9, %esi
	orl	%esi, %edx
	orl	16(%rax), %edx
	movl	8(%rax), %esi
	sall	$5, %esi
	orl	%esi, %edx
	movl	12(%rax), %eax
	sall	$2, %eax
	orl	%edx, %eax
	cmpl	%eax, %ecx
	setb	%al
	movzbl	%al, %eax
	ret
	.cfi_endproc
.LFE65:
	.size	pair_less, .-pair_less
	.type	pair_order, @function
pair_order:
.LFB67:
	.cfi_startproc
	movq	32(%rdi), %rdx
	movq	32(%rsi), %rax
	cmpq	%rax, %rdx
	je	.L46
	sbbl	%eax, %eax
	orl	$1, %eax
	ret
.L46:
	movl	4(%rdi), %edx
	movl	4(%rsi), %eax
	cmpl	%eax, %edx
	je	.L48
	setge	%al
	movzbl	%al, %eax
	leal	-1(%rax,%rax), %eax
	ret
.L48:
	movl	48(%rdi), %ecx
	movl	48(%rsi), %edx
	movl	$-1, %eax
	cmpl	%edx, %ecx
	jl	.L45
	setg	%al
	movzbl	%al, %eax
.L45:
	ret
	.cfi_endproc
.LFE67:
	.size	pair_order, .-pair_order
	.type	rank_unknown, @function
rank_unknown:
.LFB30:
	.cfi_startproc
	movq	%rdi, %r8
	movq	%rdx, %r9
	movq	(%rsi), %rdx
	movq	$0, 5128(%rsi)
	leaq	8(%rsi), %rdi
	andq	$-8, %rdi
	movq	%rsi, %rcx
	subq	%rdi, %rcx
	addl	$5136, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	cmpq	%r9, %rdx
	cmovl	%r9, %rdx
	movq	%rdx, (%rsi)
	movq	$-1, 552(%rsi)
	movq	240(%r8), %rax
	negq	%rax
	movq	%rax, 560(%rsi)
	movq	232(%r8), %rax
	movq	%rax, 576(%rsi)
	movl	$1, 584(%rsi)
	ret
	.cfi_endproc
.LFE30:
	.size	rank_unknown, .-rank_unknown
	.type	model_init_state, @function
model_init_state:
.LFB31:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	subq	$8, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %rbp
	leaq	82536(%rdi), %r12
	leaq	752488(%rdi), %r13
.L55:
	leaq	-82176(%r12), %rbx
	movl	$83744, %edx
	movl	$0, %esi
	movq	%rbx, %rdi
	call	memset@PLT
	movq	$-1, 1544(%r12)
	movq	$-1, 1552(%r12)
.L54:
	movq	$-1, (%rbx)
	movq	$-1, %rdx
	movq	%rbx, %rsi
	movq	%rbp, %rdi
	call	rank_unknown
	addq	$5136, %rbx
	cmpq	%r12, %rbx
	jne	.L54
	addq	$83744, %r12
	cmpq	%r13, %r12
	jne	.L55
	movl	$0, 670824(%rbp)
	leaq	1228784(%rbp), %rax
	addq	$1230504, %rbp
.L56:
	movl	$0, (%rax)
	addq	$40, %rax
	cmpq	%rbp, %rax
	jne	.L56
	addq	$8, %rsp
	.cfi_def_cfa_offset 40
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE31:
	.size	model_init_state, .-model_init_state
	.type	agg_init, @function
agg_init:
.LFB32:
	.cfi_startproc
	pxor	%xmm0, %xmm0
	movups	%xmm0, (%rdi)
	movups	%xmm0, 16(%rdi)
	movups	%xmm0, 32(%rdi)
	movabsq	$-9223372036854775808, %rax
	movq	%rax, 48(%rdi)
	ret
	.cfi_endproc
.LFE32:
	.size	agg_init, .-agg_init
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC0:
	.string	"pd_timing_model: bad handle %d\n"
	.text
	.type	get, @function
get:
.LFB22:
	.cfi_startproc
	movl	%edi, %edx
	cmpl	$7, %edi
	ja	.L63
	movslq	%edi, %rax
	leaq	models(%rip), %rcx
	movq	(%rcx,%rax,8), %rax
	testq	%rax, %rax
	je	.L63
	ret
.L63:
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	stderr@GOTPCREL(%rip), %rax
	movq	(%rax), %rdi
	leaq	.LC0(%rip), %rsi
	movl	$0, %eax
	call	fprintf@PLT
	movl	$0, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE22:
	.size	get, .-get
	.section	.rodata.str1.1,"aMS",@progbits,1
.LC1:
	.string	"pd_timing_model: %s\n"
	.text
	.type	error, @function
error:
.LFB23:
	.cfi_startproc
	movq	1228776(%rdi), %rax
	addq	$1, %rax
	movq	%rax, 1228776(%rdi)
	cmpq	$20, %rax
	jle	.L74
	ret
.L74:
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movq	stderr@GOTPCREL(%rip), %rax
	movq	(%rax), %rdi
	movq	%rsi, %rdx
	leaq	.LC1(%rip), %rsi
	movl	$0, %eax
	call	fprintf@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE23:
	.size	error, .-error
	.section	.rodata.str1.1
.LC2:
	.string	"too many events in one clock"
	.text
	.type	new_event, @function
new_event:
.LFB42:
	.cfi_startproc
	movq	%rdi, %rdx
	movl	769136(%rdi), %eax
	cmpl	$1023, %eax
	jg	.L82
	cltq
	leaq	(%rax,%rax,2), %rax
	salq	$5, %rax
	leaq	670832(%rdi,%rax), %rcx
	movq	$0, (%rcx)
	movq	$0, 88(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	addl	$96, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
	movl	769136(%rdx), %eax
	leal	1(%rax), %ecx
	movl	%ecx, 769136(%rdx)
	cltq
	leaq	(%rax,%rax,2), %rax
	salq	$5, %rax
	leaq	670832(%rdx,%rax), %rax
	ret
.L82:
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	leaq	.LC2(%rip), %rsi
	call	error
	movl	$0, %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE42:
	.size	new_event, .-new_event
	.section	.rodata.str1.8
	.align 8
.LC3:
	.string	"too many checked pairs in one clock"
	.text
	.type	advance, @function
advance:
.LFB49:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$72, %rsp
	.cfi_def_cfa_offset 128
	movq	%rdi, %rbp
	movl	%esi, 52(%rsp)
	movq	%rdx, %r13
	movq	%rcx, %r12
	movslq	%esi, %rax
	imulq	$83744, %rax, %rax
	movq	%rax, 56(%rsp)
	leaq	908(%rdi,%rax), %rcx
	movq	%rcx, 24(%rsp)
	leaq	82544(%rdi,%rax), %rax
	movq	%rax, 16(%rsp)
	movslq	%esi, %rax
	imulq	$83744, %rax, %r15
	leaq	(%rdi,%r15), %rax
	movq	%rax, 8(%rsp)
	movq	%r15, %r14
	jmp	.L84
.L86:
	addl	$1, %eax
	addq	$5136, %rdx
	cmpl	%r8d, %eax
	je	.L125
.L87:
	cmpl	$0, (%rdx)
	je	.L86
	movq	4(%rdx), %rsi
	cmpq	%rcx, %r13
	movq	%rcx, %rdi
	cmovbe	%r13, %rdi
	cmpq	%rdi, %rsi
	cmovb	%rsi, %rcx
	cmovb	%eax, %ebx
	jmp	.L86
.L125:
	movq	8(%rsp), %rax
	movl	84072(%rax), %r10d
	testl	%r10d, %r10d
	jle	.L88
.L109:
	movq	16(%rsp), %rsi
	movq	$-1, %rax
	movl	$-1, %r9d
	movl	$0, %edx
.L90:
	movq	(%rsi), %rdi
	cmpq	%rax, %r12
	movq	%rax, %r11
	cmovbe	%r12, %r11
	cmpq	%r11, %rdi
	cmovb	%rdi, %rax
	cmovb	%edx, %r9d
	addl	$1, %edx
	addq	$24, %rsi
	cmpl	%r10d, %edx
	jne	.L90
	testl	%r9d, %r9d
	js	.L88
	testl	%ebx, %ebx
	js	.L118
	cmpq	%rax, %rcx
	jnb	.L118
.L91:
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	movq	912(%rbp,%rax), %r15
	movq	232(%rbp), %rax
	movq	%rax, (%rsp)
	movq	8(%rsp), %rax
	movq	84096(%rax), %rdx
	movq	24(%rbp), %rcx
	movq	224(%rbp), %rax
	leaq	-1(%rax), %rsi
	cmpq	$126, %rsi
	jbe	.L112
	movq	$-1, %rsi
	testq	%rax, %rax
	jle	.L99
	jmp	.L98
.L118:
	movslq	%r9d, %rax
	leaq	(%rax,%rax,2), %rax
	leaq	(%r14,%rax,8), %rax
	movq	82552(%rbp,%rax), %rdx
	testl	%r8d, %r8d
	jle	.L93
	movq	56(%rsp), %rax
	leaq	360(%rbp,%rax), %rcx
	movl	$0, %ebx
	movslq	%r9d, %rax
	leaq	(%rax,%rax,2), %rax
	leaq	(%r14,%rax,8), %r15
	addq	%rbp, %r15
	movl	%r9d, (%rsp)
	movq	%r13, 32(%rsp)
	movq	%rcx, %r13
	movq	%r12, 40(%rsp)
	movq	%rdx, %r12
	jmp	.L95
.L94:
	addl	$1, %ebx
	addq	$5136, %r13
	cmpl	%ebx, 8(%rbp)
	jle	.L126
.L95:
	movl	82536(%r15), %eax
	btl	%ebx, %eax
	jnc	.L94
	movq	%r12, %rdx
	movq	%r13, %rsi
	movq	%rbp, %rdi
	call	rank_unknown
	jmp	.L94
.L126:
	movl	(%rsp), %r9d
	movq	32(%rsp), %r13
	movq	40(%rsp), %r12
.L93:
	movq	8(%rsp), %rbx
	movl	84072(%rbx), %eax
	movl	%eax, (%rsp)
	subl	$1, %eax
	movslq	%r9d, %r9
	leaq	(%r9,%r9,2), %rdx
	leaq	(%r14,%rdx,8), %rdx
	leaq	82528(%rbp,%rdx), %rdx
	movslq	%eax, %rcx
	leaq	(%rcx,%rcx,2), %rcx
	leaq	(%r14,%rcx,8), %rcx
	leaq	82528(%rbp,%rcx), %rcx
	movdqu	8(%rcx), %xmm0
	movups	%xmm0, 8(%rdx)
	movq	24(%rcx), %rcx
	movq	%rcx, 24(%rdx)
	movl	%eax, 84072(%rbx)
	jmp	.L84
.L88:
	testl	%ebx, %ebx
	jns	.L91
.L83:
	addq	$72, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L112:
	.cfi_restore_state
	movl	$128, %eax
.L98:
	leaq	(%rax,%r15), %rsi
.L99:
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	addq	%rbp, %rax
	movq	%rsi, 912(%rax)
	movq	936(%rax), %rsi
	cmpq	%rsi, (%rsp)
	jg	.L100
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	movl	$1, 944(%rbp,%rax)
.L101:
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	movl	928(%rbp,%rax), %eax
	movl	%eax, 32(%rsp)
	testl	%eax, %eax
	jne	.L127
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	addq	%rbp, %rax
	movq	920(%rax), %rsi
	addq	$1, %rsi
	movq	%rsi, 920(%rax)
	testb	$-128, 336(%rbp)
	je	.L84
	addq	%r15, %rdx
	andq	%rcx, %rdx
	movq	%rdx, 40(%rsp)
	addq	$1, 1228480(%rbp)
	movq	(%rsp), %rcx
	subq	%rsi, %rcx
	movl	1227896(%rbp), %esi
	cmpl	$8191, %esi
	jg	.L128
	movslq	%esi, %rdx
	leaq	0(,%rdx,8), %rax
	movq	%rax, %rdi
	subq	%rdx, %rdi
	movl	$7, 769144(%rbp,%rdi,8)
	movq	%rax, %rdi
	subq	%rdx, %rdi
	movl	52(%rsp), %r10d
	movl	%r10d, 769148(%rbp,%rdi,8)
	movq	%rax, %rdi
	subq	%rdx, %rdi
	movl	%ebx, 769152(%rbp,%rdi,8)
	movq	%rax, %rdi
	subq	%rdx, %rdi
	movl	$0, 769156(%rbp,%rdi,8)
	movq	%rax, %rdi
	subq	%rdx, %rdi
	movl	$0, 769160(%rbp,%rdi,8)
	movq	%rdi, %r8
	movq	$-16777216, %rdi
	cmpq	%rdi, %rcx
	cmovl	%rdi, %rcx
	movl	$16777215, %edi
	cmpq	%rdi, %rcx
	cmovg	%rdi, %rcx
	movq	%rcx, 769168(%rbp,%r8,8)
	movq	%r15, 769176(%rbp,%r8,8)
	movq	40(%rsp), %rdi
	movq	%rdi, 769184(%rbp,%r8,8)
	movl	%esi, 769192(%rbp,%r8,8)
	addl	$1, %esi
	movl	%esi, 1227896(%rbp)
.L104:
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	movq	(%rsp), %rcx
	leaq	1(%rcx), %rdx
	cmpq	%rdx, 920(%rbp,%rax)
	jne	.L84
	movq	%rbp, %rdi
	call	new_event
	movq	%rax, %rcx
	addl	$1, 1227928(%rbp)
	addq	$1, 1228136(%rbp)
	testq	%rax, %rax
	je	.L84
	movl	52(%rsp), %esi
	movl	%esi, (%rax)
	movl	$5, 4(%rax)
	movl	$7, 8(%rax)
	movq	$0, 16(%rax)
	movl	%ebx, 24(%rax)
	movl	$0, 28(%rax)
	movl	$0, 32(%rax)
	movslq	%ebx, %rax
	movslq	%esi, %rdx
	imulq	$5136, %rax, %rax
	imulq	$83744, %rdx, %rdx
	addq	%rdx, %rax
	addq	%rbp, %rax
	movl	968(%rax), %edx
	movl	%edx, 36(%rcx)
	movl	$0, 40(%rcx)
	movq	960(%rax), %rdi
	movq	%rdi, 48(%rcx)
	movq	%r15, 56(%rcx)
	movq	40(%rsp), %rsi
	movq	%rsi, %rax
	andq	24(%rbp), %rax
	movq	%rax, 72(%rcx)
	movq	%rdi, %rax
	subq	%r15, %rax
	addq	%rsi, %rax
	andq	24(%rbp), %rax
	movq	%rax, 64(%rcx)
	movl	670824(%rbp), %edx
	testl	%edx, %edx
	jle	.L105
	movq	%rbp, %rax
	movslq	%edx, %rdx
	leaq	0(%rbp,%rdx,8), %rsi
	jmp	.L107
.L100:
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	cmpl	$0, 944(%rbp,%rax)
	jne	.L101
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	addq	$1, %rsi
	movq	%rsi, 936(%rbp,%rax)
	jmp	.L101
.L127:
	movslq	%ebx, %rax
	imulq	$5136, %rax, %rax
	addq	%r14, %rax
	movl	$0, 928(%rbp,%rax)
.L84:
	movl	8(%rbp), %r8d
	testl	%r8d, %r8d
	jle	.L85
	movq	24(%rsp), %rdx
	movq	$-1, %rcx
	movl	$-1, %ebx
	movl	$0, %eax
	jmp	.L87
.L128:
	leaq	.LC3(%rip), %rsi
	movq	%rbp, %rdi
	call	error
	jmp	.L104
.L119:
	addq	$8, %rax
	cmpq	%rsi, %rax
	je	.L105
.L107:
	movq	670312(%rax), %rdx
	cmpq	%rdx, %r15
	jb	.L119
	cmpq	%rdx, %rdi
	jnb	.L119
	movl	$1, 32(%rsp)
.L105:
	movl	32(%rsp), %eax
	movl	%eax, 80(%rcx)
	movslq	%ebx, %rax
	movslq	52(%rsp), %rdx
	imulq	$5136, %rax, %rax
	imulq	$83744, %rdx, %rdx
	addq	%rdx, %rax
	movq	920(%rbp,%rax), %rdx
	movl	$0, %eax
	testq	%rdx, %rdx
	js	.L108
	cmpq	$16777215, %rdx
	movl	$16777215, %eax
	cmovle	%edx, %eax
.L108:
	movl	%eax, 84(%rcx)
	movl	(%rsp), %eax
	movl	%eax, 88(%rcx)
	jmp	.L84
.L85:
	movq	8(%rsp), %rax
	movl	84072(%rax), %r10d
	testl	%r10d, %r10d
	jle	.L83
	movq	$-1, %rcx
	movl	$-1, %ebx
	jmp	.L109
	.cfi_endproc
.LFE49:
	.size	advance, .-advance
	.type	set_legal, @function
set_legal:
.LFB39:
	.cfi_startproc
	movq	%rsi, %rax
	movq	336(%rdi), %rsi
	btq	%rdx, %rsi
	jnc	.L129
	movslq	%edx, %rdx
	leaq	0(,%rdx,8), %rsi
	subq	%rdx, %rsi
	leaq	(%rax,%rsi,8), %rax
	testl	%ecx, %ecx
	je	.L134
	testq	%r8, %r8
	je	.L132
	cmpl	$0, (%r8)
	je	.L132
	movdqu	(%r8), %xmm0
	movups	%xmm0, 8(%rax)
	movq	16(%r8), %rdx
	movq	%rdx, 24(%rax)
	subq	8(%r8), %r9
	movq	%r9, 32(%rax)
	movq	$0, 40(%rax)
	movl	8(%rsp), %edx
	movl	%edx, 48(%rax)
	movl	16(%rsp), %edx
	movl	%edx, 52(%rax)
	movl	$3, (%rax)
.L129:
	ret
.L134:
	movl	$2, (%rax)
	ret
.L132:
	movl	$1, (%rax)
	ret
	.cfi_endproc
.LFE39:
	.size	set_legal, .-set_legal
	.type	set_timing, @function
set_timing:
.LFB37:
	.cfi_startproc
	movq	%rcx, %rax
	movq	336(%rdi), %rcx
	btq	%rdx, %rcx
	jnc	.L135
	movslq	%edx, %rdx
	leaq	0(,%rdx,8), %rcx
	subq	%rdx, %rcx
	leaq	(%rsi,%rcx,8), %rdx
	cmpl	$0, (%rax)
	je	.L140
	movdqu	(%rax), %xmm0
	movups	%xmm0, 8(%rdx)
	movq	16(%rax), %rcx
	movq	%rcx, 24(%rdx)
	subq	8(%rax), %r8
	movq	%r8, 32(%rdx)
	movq	%r9, 40(%rdx)
	movl	8(%rsp), %eax
	movl	%eax, 48(%rdx)
	movl	16(%rsp), %eax
	movl	%eax, 52(%rdx)
	cmpq	%r9, %r8
	setl	%al
	movzbl	%al, %eax
	addl	$2, %eax
	movl	%eax, (%rdx)
.L135:
	ret
.L140:
	movl	$1, (%rdx)
	ret
	.cfi_endproc
.LFE37:
	.size	set_timing, .-set_timing
	.type	set_timing_agg, @function
set_timing_agg:
.LFB38:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	movq	%rdi, %r12
	movq	%rsi, %r13
	movl	%edx, %ebp
	movq	%rcx, %rbx
	movq	%r8, %r14
	movq	%r9, %r15
	movq	%rcx, %rdi
	call	agg_status
	movq	336(%r12), %rdx
	btq	%rbp, %rdx
	jnc	.L141
	testl	%eax, %eax
	je	.L141
	cmpl	$1, %eax
	je	.L146
	cmpl	$0, 72(%rsp)
	je	.L144
	leaq	8(%rbx), %rcx
	movl	64(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 64
	movl	64(%rsp), %eax
	pushq	%rax
	.cfi_def_cfa_offset 72
	movq	%r15, %r9
	movq	%r14, %r8
	movl	%ebp, %edx
	movq	%r13, %rsi
	movq	%r12, %rdi
	call	set_timing
	addq	$16, %rsp
	.cfi_def_cfa_offset 56
.L141:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L146:
	.cfi_restore_state
	movslq	%ebp, %rbp
	leaq	0(,%rbp,8), %rax
	subq	%rbp, %rax
	movl	$1, 0(%r13,%rax,8)
	jmp	.L141
.L144:
	leaq	8(%rbx), %rcx
	movl	36(%rbx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 64
	movl	32(%rbx), %eax
	pushq	%rax
	.cfi_def_cfa_offset 72
	movq	%r15, %r9
	movq	%r14, %r8
	movl	%ebp, %edx
	movq	%r13, %rsi
	movq	%r12, %rdi
	call	set_timing
	addq	$16, %rsp
	.cfi_def_cfa_offset 56
	jmp	.L141
	.cfi_endproc
.LFE38:
	.size	set_timing_agg, .-set_timing_agg
	.section	.rodata.str1.8
	.align 8
.LC4:
	.string	"pd_timing_model: bad geometry\n"
	.text
	.globl	pdtm_new
	.type	pdtm_new, @function
pdtm_new:
.LFB53:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$24, %rsp
	.cfi_def_cfa_offset 80
	movl	%ecx, 12(%rsp)
	leal	-1(%rdi), %eax
	cmpl	$7, %eax
	ja	.L148
	movl	%edi, %r13d
	movl	%esi, %r14d
	movl	%edx, %r15d
	movl	%r8d, %r12d
	leal	-1(%rsi), %eax
	cmpl	$15, %eax
	ja	.L148
	leal	-1(%rdx), %eax
	cmpl	$7, %eax
	ja	.L148
	leal	-1(%rcx), %eax
	cmpl	$3, %eax
	ja	.L148
	leal	-1(%r8), %eax
	cmpl	$63, %eax
	ja	.L148
	leaq	models(%rip), %rax
	movl	$0, %ebx
.L152:
	cmpq	$0, (%rax)
	je	.L151
	addl	$1, %ebx
	addq	$8, %rax
	cmpl	$8, %ebx
	jne	.L152
	movl	$-1, %ebx
	jmp	.L147
.L148:
	movq	stderr@GOTPCREL(%rip), %rax
	movq	(%rax), %rcx
	movl	$30, %edx
	movl	$1, %esi
	leaq	.LC4(%rip), %rdi
	call	fwrite@PLT
	movl	$-1, %ebx
	jmp	.L147
.L151:
	cmpl	$8, %ebx
	je	.L154
	movl	$1233112, %esi
	movl	$1, %edi
	call	calloc@PLT
	movq	%rax, %rbp
	testq	%rax, %rax
	je	.L155
	movl	$1, (%rax)
	movl	%r13d, 4(%rax)
	movl	%r14d, 8(%rax)
	movl	%r15d, 12(%rax)
	movl	12(%rsp), %eax
	movl	%eax, 16(%rbp)
	movl	%r12d, 20(%rbp)
	movq	$-1, %rax
	cmpl	$63, %r12d
	jg	.L153
	movl	$1, %eax
	movl	%r12d, %ecx
	salq	%cl, %rax
	subq	$1, %rax
.L153:
	movq	%rax, 24(%rbp)
	movq	$-1, 336(%rbp)
	movq	$-1, 344(%rbp)
	movl	$1, 352(%rbp)
	movq	%rbp, %rdi
	call	model_init_state
	movslq	%ebx, %rax
	leaq	models(%rip), %rdx
	movq	%rbp, (%rdx,%rax,8)
.L147:
	movl	%ebx, %eax
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
.L154:
	.cfi_restore_state
	movl	$-1, %ebx
	jmp	.L147
.L155:
	movl	$-1, %ebx
	jmp	.L147
	.cfi_endproc
.LFE53:
	.size	pdtm_new, .-pdtm_new
	.globl	pdtm_free
	.type	pdtm_free, @function
pdtm_free:
.LFB54:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	call	get
	testq	%rax, %rax
	je	.L159
	movq	%rax, %rdi
	call	free@PLT
	movslq	%ebx, %rbx
	leaq	models(%rip), %rax
	movq	$0, (%rax,%rbx,8)
.L159:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE54:
	.size	pdtm_free, .-pdtm_free
	.globl	pdtm_reset
	.type	pdtm_reset, @function
pdtm_reset:
.LFB55:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	call	get
	testq	%rax, %rax
	je	.L162
	movq	%rax, %rbx
	movq	%rax, %rdi
	call	model_init_state
	movl	$0, 769136(%rbx)
	movl	$0, 1227896(%rbx)
	movl	$0, 1230504(%rbx)
	movl	$0, 1228072(%rbx)
	movq	$0, 1227900(%rbx)
	movq	$0, 1228064(%rbx)
	leaq	1227908(%rbx), %rdi
	andq	$-8, %rdi
	subl	%edi, %ebx
	leal	1228072(%rbx), %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	movl	$0, %eax
	rep stosq
.L162:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE55:
	.size	pdtm_reset, .-pdtm_reset
	.globl	pdtm_set_timing
	.type	pdtm_set_timing, @function
pdtm_set_timing:
.LFB56:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%esi, %ebx
	movl	%edx, %ebp
	call	get
	testq	%rax, %rax
	je	.L165
	cmpl	$37, %ebx
	jbe	.L168
.L165:
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L168:
	.cfi_restore_state
	movslq	%ebx, %rsi
	movzwl	%bp, %edx
	movq	%rdx, 32(%rax,%rsi,8)
	jmp	.L165
	.cfi_endproc
.LFE56:
	.size	pdtm_set_timing, .-pdtm_set_timing
	.globl	pdtm_set_rule_enable
	.type	pdtm_set_rule_enable, @function
pdtm_set_rule_enable:
.LFB57:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rsi, %rbx
	call	get
	testq	%rax, %rax
	je	.L169
	movq	%rbx, 336(%rax)
.L169:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE57:
	.size	pdtm_set_rule_enable, .-pdtm_set_rule_enable
	.globl	pdtm_set_margin_mask
	.type	pdtm_set_margin_mask, @function
pdtm_set_margin_mask:
.LFB58:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movq	%rsi, %rbx
	call	get
	testq	%rax, %rax
	je	.L172
	movq	%rbx, 344(%rax)
.L172:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE58:
	.size	pdtm_set_margin_mask, .-pdtm_set_margin_mask
	.globl	pdtm_set_enable
	.type	pdtm_set_enable, @function
pdtm_set_enable:
.LFB59:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movl	%esi, %r14d
	call	get
	testq	%rax, %rax
	je	.L175
	movq	%rax, %r12
	testl	%r14d, %r14d
	je	.L177
	movl	352(%rax), %r13d
	testl	%r13d, %r13d
	jne	.L177
	cmpl	$0, 4(%rax)
	jle	.L177
	leaq	82536(%rax), %rbp
.L178:
	leaq	-82176(%rbp), %rbx
	movq	%rbp, %r15
.L179:
	movq	1544(%rbp), %rdx
	movq	%rbx, %rsi
	movq	%r12, %rdi
	call	rank_unknown
	addq	$5136, %rbx
	cmpq	%rbp, %rbx
	jne	.L179
	movl	$0, 1536(%r15)
	addl	$1, %r13d
	addq	$83744, %rbp
	cmpl	%r13d, 4(%r12)
	jg	.L178
.L177:
	testl	%r14d, %r14d
	setne	%al
	movzbl	%al, %eax
	movl	%eax, 352(%r12)
.L175:
	addq	$8, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi