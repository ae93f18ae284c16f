#pragma once

#include "env.h"

namespace tb {

// the four track registers, in the shadow bank
void write_trk(Env& env, const TrackSettings& cfg);

void test_trk_vertex(Env& env);
void test_trk_assoc(Env& env);
void test_trk_iso(Env& env);
void test_trk_swap(Env& env);

}  // namespace tb
