ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= build/unit_dma

.PHONY: test

test:
	cd $(ROOT) && bash dv/unit/dma/run.sh $(BUILD)
