# =============================================================================
# coverage.mk : line, branch and cover-point coverage
# =============================================================================
# Included from the top-level Makefile, which sets BUILD and JOBS.

COV_OUT    ?= $(BUILD)/cov
COV_TARGET ?= 90

.PHONY: coverage

coverage:
	bash dv/scripts/make_clips.sh $(COV_OUT)/clips
	python3 dv/scripts/coverage.py --build $(COV_OUT) --clips $(COV_OUT)/clips \
	  --jobs $(JOBS) --target $(COV_TARGET)
