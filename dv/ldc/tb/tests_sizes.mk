# SMALLEST AND LARGEST SIZES
LDC_TESTS += tiny_sizes@1 tiny_sizes@2 largest_sizes@1
