# hold settings of the last step
include $(dir $(DESIGN_CONFIG))bb_qr_op_last.mk
