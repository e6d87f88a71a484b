# THROUGHPUT OVER THE POSE RANGE
# Eight pose corners on the top, middle and bottom bands of a 1080-line display, four corners
# an entry so that the entries run in parallel.
TESTS += throughput_range_top_yaw_plus@1 throughput_range_top_yaw_minus@1 \
	throughput_range_middle_yaw_plus@1 throughput_range_middle_yaw_minus@1 \
	throughput_range_bottom_yaw_plus@1 throughput_range_bottom_yaw_minus@1

# The lowest figure over every corner that ran, printed with the totals of make test
TEST_SUMMARY += logs=$$(ls $(RESULTS)/throughput_range_*.log 2>/dev/null); \
	[ -z "$$logs" ] || grep -h '^minimum ' $$logs | sort -k2,2g | head -n 1 | \
	sed 's/^minimum /throughput over the pose range: lowest /';
