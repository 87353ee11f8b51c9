# The flow names the child in DESIGN_NAME, and the parent's THN_UNIT would
# otherwise reach this file from the command line.
override THN_UNIT := $(DESIGN_NAME)
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
