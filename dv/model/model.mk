# REFERENCE MODEL
# The model is a plain library that the testbench links. Its self-test has a main of its own,
# so it is kept out of MODEL_SOURCES.
BUILD ?= build
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra

MODEL_SOURCES := $(filter-out dv/model/model_selftest.cpp,$(wildcard dv/model/*.cpp))
MODEL_HEADERS = $(wildcard dv/model/*.h) sw/atw_regs.h
MODEL_BUILD = $(BUILD)/model
MODEL_SELFTEST = $(MODEL_BUILD)/model_selftest

.PHONY: model_selftest model_scipy

model_selftest: $(MODEL_SELFTEST)
	$(MODEL_SELFTEST)

$(MODEL_SELFTEST): $(MODEL_SOURCES) dv/model/model_selftest.cpp $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -Idv/model -Isw -o $@ $(MODEL_SOURCES) dv/model/model_selftest.cpp

# The SciPy comparison checked on its own rendering, then on a band written by the model
model_scipy: $(MODEL_SELFTEST)
	$(PYTHON) dv/scripts/compare_scipy.py --selftest
	@rm -rf $(MODEL_BUILD)/scipy_case && mkdir -p $(MODEL_BUILD)/scipy_case
	$(MODEL_SELFTEST) --write-case $(MODEL_BUILD)/scipy_case
	$(PYTHON) dv/scripts/compare_scipy.py $(MODEL_BUILD)/scipy_case
