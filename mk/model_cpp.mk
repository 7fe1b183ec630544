# C++ transaction model, its unit tests and the traffic estimate

CPPMODEL_BUILD := $(BUILD)/model_cpp
CPPMODEL_INCLUDES := -Idv/cpp/codec -Idv/cpp/model -Idv/cpp/workload
CPPMODEL_SOURCES := $(wildcard dv/cpp/model/*.cpp) dv/cpp/workload/zf_workload.cpp \
  $(wildcard dv/cpp/codec/zf_codec.cpp)
CPPMODEL_HEADERS := $(wildcard dv/cpp/model/*.h dv/cpp/workload/*.h dv/cpp/codec/*.h)

$(CPPMODEL_BUILD)/model_tests: dv/cpp/model/tests/model_tests.cpp $(CPPMODEL_SOURCES) $(CPPMODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) $(CPPMODEL_INCLUDES) -o $@ $< $(CPPMODEL_SOURCES)

$(CPPMODEL_BUILD)/traffic_estimate: dv/cpp/workload/traffic_estimate.cpp $(CPPMODEL_SOURCES) $(CPPMODEL_HEADERS)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS) $(CPPMODEL_INCLUDES) -o $@ $< $(CPPMODEL_SOURCES)

.PHONY: test-model traffic-estimate

test-model: $(CPPMODEL_BUILD)/model_tests
	@$<

# Prints the expected figures of the Target workloads document
traffic-estimate: $(CPPMODEL_BUILD)/traffic_estimate
	@set -o pipefail; $< | tee $(CPPMODEL_BUILD)/traffic_estimate.txt

TEST_TARGETS += test-model
