# REPLAY INTERPOLATOR MODEL
.PHONY: test-itp-model
TEST_TARGETS += test-itp-model

test-itp-model:
	mkdir -p $(BUILD)/model
	python3 -m unittest -v dv/model/test_itp_model.py 2>&1 | tee $(BUILD)/model/test_itp_model.log
