-F common/common.f
-F units.f
