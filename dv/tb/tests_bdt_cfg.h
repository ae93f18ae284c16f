#pragma once

#include "env.h"

namespace tb {

void test_bdt_random(Env& env);
void test_bdt_swap(Env& env);
void test_bdt_table_bound(Env& env);
void test_bdt_reset(Env& env);

}  // namespace tb
