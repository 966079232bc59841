ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= build/unit_dma

.PHONY: test build

# An empty seed list builds the bench without running it.
build:
	cd $(ROOT) && DMA_SEEDS= bash dv/unit/dma/run.sh build/unit_dma

test:
	cd $(ROOT) && bash dv/unit/dma/run.sh $(BUILD)
