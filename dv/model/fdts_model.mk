# FDTS REFERENCE MODEL
# Table derivation against the reference documents, the bit-true classifier
# against brute force, the distance figures and the vector writer.
TEST_TARGETS += test-fdts-model

.PHONY: test-fdts-model
test-fdts-model:
	mkdir -p $(BUILD)/fdts-model
	PYTHONDONTWRITEBYTECODE=1 FDTS_MODEL_OUT=$(abspath $(BUILD))/fdts-model python3 dv/model/test_fdts_model.py
