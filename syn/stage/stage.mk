# Synthesis and slow-corner timing of one level stage. Include from the top
# Makefile, or run alone: make -f syn/stage/stage.mk syn-stage

BUILD ?= build

.PHONY: syn-stage
syn-stage:
	syn/stage/run.sh $(BUILD)/syn-stage
