// Gambrel-VX, paths relative to this list
-F ../common/common.f
-F vec.f
