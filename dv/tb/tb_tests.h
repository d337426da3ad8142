// Test registry
#pragma once
#include <map>
#include <string>

#include "tb_harness.h"

namespace tb {

using TestFn = void (*)(Harness &);
const std::map<std::string, TestFn> &tests();

}  // namespace tb
