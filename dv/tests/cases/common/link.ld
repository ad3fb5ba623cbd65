OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
    ITCM (rx) : ORIGIN = 0x10000000, LENGTH = 64K
    DTCM (rw) : ORIGIN = 0x20000000, LENGTH = 64K
}

STACK_SIZE = 4K;

SECTIONS
{
    .text : {
        KEEP(*(.text.init))
        *(.text .text.*)
    } > ITCM

    /* The ITCM is fetch only, so every constant is placed in the DTCM. */
    .data : {
        *(.rodata .rodata.* .srodata .srodata.*)
        *(.data .data.*)
        __global_pointer$ = . + 0x800;
        *(.sdata .sdata.*)
        . = ALIGN(4);
    } > DTCM

    .bss (NOLOAD) : {
        __bss_start = .;
        *(.sbss .sbss.* .bss .bss.* COMMON)
        . = ALIGN(4);
        __bss_end = .;
    } > DTCM

    __stack_top = ORIGIN(DTCM) + LENGTH(DTCM);
    __stack_limit = __stack_top - STACK_SIZE;
    ASSERT(__bss_end <= __stack_limit, "DTCM overflows into the stack")

    /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
