# LENS CORRECTOR CACHE
LDC_CACHE_PROOFS := ldc_cache_fill:list ldc_cache_fill:life ldc_cache_fill:cover \
	ldc_cache_queue:prove ldc_cache_queue:prove_deep ldc_cache_queue:cover
FORMAL_PROOFS += $(LDC_CACHE_PROOFS)
LDC_FORMAL_PROOFS += $(LDC_CACHE_PROOFS)
