TESTS += fabric_endpoint_selftest

FABRIC_MODEL_SRCS := dv/fabric/link_endpoint.cpp dv/sim/wire.cpp

$(BUILD)/fabric_endpoint_selftest/tb_endpoint: dv/fabric/tb_endpoint.cpp $(FABRIC_MODEL_SRCS) \
    dv/fabric/link_endpoint.h dv/sim/wire.h dv/sim/rng.h dv/sim/fabric_if.h
	mkdir -p $(dir $@)
	g++ -std=c++17 -O2 -Wall -Wextra -Idv/fabric -Idv/sim -o $@ dv/fabric/tb_endpoint.cpp \
	  $(FABRIC_MODEL_SRCS) -lz

test-fabric_endpoint_selftest: $(BUILD)/fabric_endpoint_selftest/tb_endpoint
	$(BUILD)/fabric_endpoint_selftest/tb_endpoint
