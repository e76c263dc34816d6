// Shared check counter and reference formulas of the model self-test
#ifndef TEST_CHECK_H
#define TEST_CHECK_H

#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../dsd_model.h"

inline int failures = 0;
inline int checks = 0;

inline void check(bool ok, const std::string& what) {
  checks++;
  if (!ok) {
    failures++;
    if (failures < 30) std::printf("FAIL: %s\n", what.c_str());
  }
}

// Node metric and child order of the detection chapter, written again from the text
int ref_energy(int mod, int value);
int64_t ref_shifted(int64_t centre, int factor);
uint32_t ref_order_term(int64_t shifted, int value);
std::vector<int> ref_axis_set(int64_t shifted, int side);
dsd::Cplx ref_centre(const dsd::Task& task, int k, const int* value_re, const int* value_im);
int64_t ref_increment(const dsd::Cplx& centre, int mod, int value_re, int value_im, int weight);
uint32_t ref_path_metric(const dsd::Task& task, const int* index_re, const int* index_im);
int consistent_factor(int mod, int weight);

dsd::Task random_task(std::mt19937& rng, int nt, int mod_max, int weight_max);

void test_search(std::mt19937& rng);
void test_jobs(std::mt19937& rng);
void test_health(std::mt19937& rng);
void test_interference(std::mt19937& rng);
void test_lookahead(std::mt19937& rng);
void test_apri(std::mt19937& rng);
void test_apri_jobs(std::mt19937& rng);
void test_nr8_units(std::mt19937& rng);
void test_nr8_jobs(std::mt19937& rng);

#endif
