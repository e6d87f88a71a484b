# READ ERRORS
# The line and mesh error tests also run on the builds with eight-beat bursts and with eight
# outstanding reads.
LDC_TESTS += line_error@1 line_error@2 mesh_error@1 errors_two_frames@1 \
	error_mixed@1 error_mixed@2 line_error@3@w64 mesh_error@2@r8
