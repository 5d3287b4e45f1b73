# Front-end resampler check

.PHONY: test-fe

test-fe:
	@echo "fe: running the resampler loss check"
	@python3 dv/fe/resampler_loss.py
