ROOT := $(abspath ../..)
BUILD_DIR := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(or $(BUILD),build))
OUT ?= $(BUILD_DIR)/csr
BUILDS := large small proof

.PHONY: test header

test: header

header:
	@for build in $(BUILDS); do ./check_header.sh $$build $(OUT)/header_$$build; done
