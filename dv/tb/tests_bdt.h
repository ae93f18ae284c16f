#pragma once

#include "env.h"

namespace tb {

void test_bdt_features(Env& env);
void test_bdt_zero_features(Env& env);
void test_bdt_depth(Env& env);
void test_bdt_extremes(Env& env);
void test_bdt_score_cond(Env& env);
void test_bdt_menu(Env& env);

}  // namespace tb
