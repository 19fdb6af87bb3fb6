/* ========================================================================= */
/* snippet.ld : snippet image and scratch layout                             */
/* ========================================================================= */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  image   (rx) : ORIGIN = 0x80000000, LENGTH = 4096
  scratch (rw) : ORIGIN = 0x80010000, LENGTH = 1024
}

PHDRS
{
  code    PT_LOAD;
  scratch PT_LOAD;
}

SECTIONS
{
  /* The image header takes the first 32 bytes and is written by the image
     builder, so code starts at entry offset 0x20. */
  .text ORIGIN(image) + 0x20 :
  {
    *(.text.entry)
    *(.text .text.*)
    *(.rodata .rodata.*)
    . = ALIGN(4);
    __text_end = .;
  } > image :code

  /* Initialised data becomes the scratch template */
  .data ORIGIN(scratch) :
  {
    *(.data .data.*)
    . = ALIGN(8);
    __data_end = .;
  } > scratch :scratch

  .bss (NOLOAD) :
  {
    *(.bss .bss.*)
    __bss_end = .;
  } > scratch :scratch

  /DISCARD/ :
  {
    *(.comment)
  }
}
