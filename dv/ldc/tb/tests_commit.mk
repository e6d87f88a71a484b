# COMMIT, VALIDATION AND LATE FRAMES
LDC_TESTS += commit_next_vsync@1 commit_vsync_cycle@1 commit_vsync_cycle@2 commit_replace@1 \
	commit_rejected@1 commit_due_set@1 late_frame_inflight@1 late_frame_inflight@2
# A second vsync swept around the first pixel of the frame the first one started
LDC_TESTS += vsync_before_first_pixel@1 vsync_before_first_pixel@2
