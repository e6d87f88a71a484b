# LENS CORRECTOR OUTPUT FIFO, FETCH ADDRESSES AND ABORT
LDC_IO_PROOFS := ldc_fifo:gray ldc_fifo:order ldc_fifo:shown ldc_fifo:room ldc_fifo:bridge \
	ldc_fifo:bridge_warm ldc_fifo:cover ldc_fetch:prove ldc_fetch:prove_wide ldc_fetch:cover \
	ldc_abort:prove ldc_abort:cover
FORMAL_PROOFS += $(LDC_IO_PROOFS)
LDC_FORMAL_PROOFS += $(LDC_IO_PROOFS)
# PDR takes three to four minutes on each of these two, more when the machine is loaded.
FORMAL_TIMEOUT_ldc_fifo_shown ?= 600
FORMAL_TIMEOUT_ldc_fifo_room ?= 600
# Each bridge task takes five to six minutes with two at a time. The limit is twice that, so a
# loaded machine does not end a proof that would close.
FORMAL_TIMEOUT_ldc_fifo_bridge ?= 1200
FORMAL_TIMEOUT_ldc_fifo_bridge_warm ?= 1200
