#pragma once

#include <cstdint>
#include <vector>

#include "env.h"

namespace tb {

uint32_t tau_word(const Truth& tau, unsigned iso_frac);
bool calorimeter_whole(const eul::CrossingResult& x);

// the model's tau rows and sorted list against the expected taus, given in row and slot order
void check_taus(Env& env, const eul::CrossingResult& x, const std::vector<Truth>& want, unsigned iso_frac);
// the taus the generator marked are exactly the seeds of the grid
void check_placed(Env& env, const eul::CrossingResult& x, const Event& ev, unsigned seed_thr);
// beats 24 to 27 of a record against the sorted list of the expected taus
void check_tau_record(Env& env, const RecordBeats& r, uint64_t n, const std::vector<Truth>& want, unsigned iso_frac);

void test_tau_showers(Env& env);
void test_tau_corners(Env& env);
void test_tau_menus(Env& env);
void test_tau_swap(Env& env);

}  // namespace tb
