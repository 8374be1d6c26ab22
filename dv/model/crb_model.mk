# MODEL SELF-TESTS
.PHONY: test-model
TEST_TARGETS += test-model

test-model:
	mkdir -p $(BUILD)/model
	python3 -m unittest -v dv/model/test_crb_model.py 2>&1 | tee $(BUILD)/model/test_model.log
