// Shared check counter of the model self-test
#ifndef TEST_CHECK_H
#define TEST_CHECK_H

#include <cstdio>
#include <random>
#include <string>

inline int failures = 0;
inline int checks = 0;

inline void check(bool ok, const std::string& what) {
  checks++;
  if (!ok) {
    failures++;
    if (failures < 30) std::printf("FAIL: %s\n", what.c_str());
  }
}

void test_jobs(std::mt19937& rng);
void test_health(std::mt19937& rng);

#endif
