# Reference model builds and self-checks; run from the repository root with make -f dv/model/Makefile
include tools/tools.mk

BUILD := build/model
CXX ?= g++
CXXFLAGS := -O2 -std=c++17 -Wall -Wextra
MODEL := dv/model/bb_model.cpp dv/model/bb_model.h

.PHONY: model-test selftest qam4096 float qr-ref layout accuracy eight-rx

model-test: selftest qam4096 float qr-ref layout eight-rx

# The zero-forcing rows are compared with the release 3.0 model, taken from
# the repository's history into the build folder.
RELEASE30 := 5db1fde
RELEASE30_DIR := $(BUILD)/release30

$(BUILD)/bb_model_selftest: dv/model/test/bb_model_selftest.cpp $(MODEL)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -o $@ dv/model/test/bb_model_selftest.cpp dv/model/bb_model.cpp

$(BUILD)/bb_model_qam4096: dv/model/test/bb_model_qam4096.cpp $(MODEL)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -o $@ dv/model/test/bb_model_qam4096.cpp dv/model/bb_model.cpp

$(BUILD)/libbb_model.so: dv/model/bb_model_capi.cpp $(MODEL)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -shared -fPIC -o $@ dv/model/bb_model.cpp dv/model/bb_model_capi.cpp

$(RELEASE30_DIR)/libbb_model.so:
	rm -rf $(RELEASE30_DIR)
	mkdir -p $(RELEASE30_DIR)
	git archive $(RELEASE30) dv/model/bb_model.cpp dv/model/bb_model.h dv/model/bb_model_capi.cpp | tar -x -C $(RELEASE30_DIR)
	$(CXX) $(CXXFLAGS) -shared -fPIC -o $@ $(RELEASE30_DIR)/dv/model/bb_model.cpp $(RELEASE30_DIR)/dv/model/bb_model_capi.cpp

selftest: $(BUILD)/bb_model_selftest
	$(BUILD)/bb_model_selftest

qam4096: $(BUILD)/bb_model_qam4096
	$(BUILD)/bb_model_qam4096

float: $(BUILD)/libbb_model.so
	python3 dv/model/test/test_bb_model_float.py $(BUILD)/libbb_model.so

qr-ref: $(BUILD)/libbb_model.so
	python3 dv/model/test/test_bb_model_qr_ref.py $(BUILD)/libbb_model.so

eight-rx: $(BUILD)/libbb_model.so $(RELEASE30_DIR)/libbb_model.so
	python3 dv/model/test/test_bb_model_8rx.py $(BUILD)/libbb_model.so $(RELEASE30_DIR)/libbb_model.so

layout:
	$(call sim_cmd,dv/model/test/bb_model_layout.f,dv/model/bb_model.cpp dv/model/test/bb_layout_dpi.cpp,bb_model_layout_tb,1,)

accuracy: $(BUILD)/libbb_model.so
	cd dv/py && python3 bb_accuracy.py
