# LATE LATCH AND COMMIT TESTS
TESTS += pose_framing@1 pose_in_latch_cycle@1 pose_freshness@1 pose_between_eyes@1 \
	stale_limit@1 band_lead_32@1 timing_1080p@1 \
	commit_rules@1 commit_status_newest@1 commit_shadow_any_time@1 commit_in_vsync_cycle@1 rearm_64@1 overrun@1 \
	commit_delayed_switch@1 enable_after_abort@1
