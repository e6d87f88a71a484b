# SMALLEST SIZES
LDC_TESTS += tiny_sizes@1 tiny_sizes@2
