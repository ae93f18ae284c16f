#pragma once

#include "env.h"

namespace tb {

void test_cover_pileup_clamp(Env& env);
void test_cover_phase_marks(Env& env);
void test_cover_swap_busy(Env& env);
void test_cover_rules(Env& env);
void test_cover_tracks_window(Env& env);

}  // namespace tb
