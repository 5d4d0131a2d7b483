// the reference model and the testbench's DPI functions as one translation unit,
// so that either simulator takes a single C++ file
#include "../model/transform.cpp"
#include "../model/cube.cpp"
#include "../model/coder.cpp"
#include "../model/packet.cpp"
#include "../model/scene.cpp"
#include "lane_dpi.cpp"
