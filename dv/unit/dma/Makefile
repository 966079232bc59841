ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)

.PHONY: test

test:
	cd $(ROOT) && bash dv/unit/dma/run.sh build/unit_dma
