# Reference model builds and self-checks; run from the repository root with make -f dv/model/Makefile
include tools/tools.mk

BUILD := build/model
CXX ?= g++
CXXFLAGS := -O2 -std=c++17 -Wall -Wextra
MODEL := dv/model/bb_model.cpp dv/model/bb_model.h

.PHONY: model-test selftest qam4096 float qr-ref layout accuracy eight-rx

model-test: selftest qam4096 float qr-ref layout eight-rx

# The 4-antenna rows are compared with the release 2.0 model, taken from the
# repository's history into the build folder.
RELEASE2 := a43cb61
RELEASE2_DIR := $(BUILD)/release2

$(BUILD)/bb_model_selftest: dv/model/test/bb_model_selftest.cpp $(MODEL)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -o $@ dv/model/test/bb_model_selftest.cpp dv/model/bb_model.cpp

$(BUILD)/bb_model_qam4096: dv/model/test/bb_model_qam4096.cpp $(MODEL)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -o $@ dv/model/test/bb_model_qam4096.cpp dv/model/bb_model.cpp

$(BUILD)/libbb_model.so: dv/model/bb_model_capi.cpp $(MODEL)
	mkdir -p $(BUILD)
	$(CXX) $(CXXFLAGS) -shared -fPIC -o $@ dv/model/bb_model.cpp dv/model/bb_model_capi.cpp

$(RELEASE2_DIR)/libbb_model.so:
	rm -rf $(RELEASE2_DIR)
	mkdir -p $(RELEASE2_DIR)
	git archive $(RELEASE2) dv/model/bb_model.cpp dv/model/bb_model.h dv/model/bb_model_capi.cpp | tar -x -C $(RELEASE2_DIR)
	$(CXX) $(CXXFLAGS) -shared -fPIC -o $@ $(RELEASE2_DIR)/dv/model/bb_model.cpp $(RELEASE2_DIR)/dv/model/bb_model_capi.cpp

selftest: $(BUILD)/bb_model_selftest
	$(BUILD)/bb_model_selftest

qam4096: $(BUILD)/bb_model_qam4096
	$(BUILD)/bb_model_qam4096

float: $(BUILD)/libbb_model.so
	python3 dv/model/test/test_bb_model_float.py $(BUILD)/libbb_model.so

qr-ref: $(BUILD)/libbb_model.so
	python3 dv/model/test/test_bb_model_qr_ref.py $(BUILD)/libbb_model.so

eight-rx: $(BUILD)/libbb_model.so $(RELEASE2_DIR)/libbb_model.so
	python3 dv/model/test/test_bb_model_8rx.py $(BUILD)/libbb_model.so $(RELEASE2_DIR)/libbb_model.so

layout:
	$(call sim_cmd,dv/model/test/bb_model_layout.f,dv/model/bb_model.cpp dv/model/test/bb_layout_dpi.cpp,bb_model_layout_tb,1,)

accuracy: $(BUILD)/libbb_model.so
	cd dv/py && python3 bb_accuracy.py
