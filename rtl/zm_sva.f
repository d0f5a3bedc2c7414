-F common/sva.f
