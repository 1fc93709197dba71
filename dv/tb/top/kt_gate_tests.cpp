#include "kt_tests.h"

namespace kt {

const std::vector<TestCase>& gate_test_cases() {
  static const std::vector<TestCase> cases = {};
  return cases;
}

}  // namespace kt
