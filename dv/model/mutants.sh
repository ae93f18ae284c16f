#!/bin/bash
# Deliberate test bugs: each one is applied to a copy of the model sources under the build folder,
# and the self-tests must fail on every copy.
set -u
src=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model/mutants}
cxx=${CXX:-g++}
mkdir -p "$out"
survived=0
only=${MUTANTS:-}

mutant() {
  local name=$1 file=$2 from=$3 to=$4 dir=$out/$1
  if [ -n "$only" ] && [[ "$name" != $only ]]; then
    return
  fi
  rm -rf "$dir"
  mkdir -p "$dir"
  cp "$src"/*.cpp "$src"/*.h "$dir"/
  if ! python3 - "$dir/$file" "$from" "$to" <<'PY'
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
if old not in text:
    sys.exit(1)
open(path, 'w').write(text.replace(old, new, 1))
PY
  then
    echo "MUTANT $name NOT-APPLIED"
    survived=1
    return
  fi
  if ! $cxx -std=c++17 -O2 -I"$dir" "$dir"/eul_calc.cpp "$dir"/eul_model.cpp "$dir"/test_model.cpp -o "$dir"/test \
      2>"$dir"/build.txt; then
    echo "MUTANT $name BUILD-ERROR"
    survived=1
    return
  fi
  if "$dir"/test >"$dir"/out.txt; then
    echo "MUTANT $name SURVIVED"
    survived=1
  else
    echo "MUTANT $name KILLED $(grep -c ' FAIL ' "$dir"/out.txt)"
  fi
}

mutant seam_tie eul_calc.cpp 'if (!(e > em_at(g, r + d[0], c + d[1]))) return false;' \
  'if (!(e >= em_at(g, r + d[0], c + d[1]))) return false;'
mutant prescale eul_calc.cpp 'if (acc >= factor) {' 'if (acc > factor) {'
mutant muon_dup eul_calc.cpp 'b == wrap(a - 1, 4)' 'b == wrap(a + 1, 4)'
mutant occ_mask eul_calc.cpp 'if (!masked && std::max' 'if (std::max'
mutant crc_order eul_calc.cpp 'for (int b = 34; b >= 0; --b) bits.push_back((w >> b) & 1);' \
  'for (int b = 0; b <= 34; ++b) bits.push_back((w >> b) & 1);'
mutant jet_window eul_calc.cpp 'for (int a = i - 2; a <= i + 1; ++a)
    for (int b = j - 1; b <= j + 2; ++b) s += st_at(st, a, b);' 'for (int a = i - 1; a <= i + 2; ++a)
    for (int b = j - 1; b <= j + 2; ++b) s += st_at(st, a, b);'
mutant error_wins eul_model.cpp 'if (!bits[l] || lanes_[l].err_cycle == t) continue;' 'if (!bits[l]) continue;'
mutant guard eul_model.cpp 'bool ready_ok = ready_prev_ && !(blocked_ && t - 1 <= block_until_);' \
  'bool ready_ok = ready_prev_;'
mutant held eul_model.cpp 'd.veto_held = held_ >= kMaxHeld;' 'd.veto_held = held_ > kMaxHeld;'
mutant decision_cycle eul_model.cpp 'if (x->tag.start + kLatency - 1 != cycle_) break;' \
  'if (x->tag.start + kLatency - 2 != cycle_) break;'
mutant bad_phase eul_model.cpp 'if (s.bad_phases == 0x3FF) s.bad_phases = 0;' ''
mutant twin_lock eul_model.cpp 'if (ct && valid && crc_ok && !twin) {' 'if (ct && valid && crc_ok) {'
mutant twin_mark eul_model.cpp '} else if (!(valid && crc_ok)) {' '} else if (!(valid && crc_ok) || twin) {'
mutant rule_window eul_model.cpp 'i + 1 < w' 'i < w'
mutant tau_seam_tie eul_calc.cpp 'if (!(s > st_at(st, i + d[0], j + d[1]))) return false;' \
  'if (!(s >= st_at(st, i + d[0], j + d[1]))) return false;'
mutant tau_iso_equal eul_calc.cpp '<= uint64_t(cfg.iso_frac) * t' '< uint64_t(cfg.iso_frac) * t'
mutant tau_edge eul_calc.cpp 'edge[4][2] = {{-1, 0}, {0, -1}, {0, 1}, {1, 0}}' 'edge[4][2] = {{-1, 0}, {0, -1}, {0, 1}, {1, 1}}'
mutant tau_list_bit eul_calc.cpp 'int list_a = int(field(w, 3, 2) | (field(w, 52, 1) << 2));' \
  'int list_a = int(field(w, 3, 2));'
mutant tau_pair eul_calc.cpp 'if (a.list > 2 || b.list > 2) return false;' 'if (a.list == 3 || b.list == 3) return false;'
mutant tau_cond_mask eul_model.cpp '0xFF3FFFFF' '0xFF0FFFFF'
mutant tau_word eul_model.cpp '(uint32_t(k.eta & 15) << 25)' '(uint32_t(k.eta & 15) << 24)'
mutant tau_seed_mask eul_model.cpp 'info = {0x1FFF, 16}' 'info = {0xFFF, 16}'
mutant vtx_tie eul_calc.cpp 'if (w[m] > top) {' 'if (w[m] >= top) {'
mutant vtx_wrap eul_calc.cpp 'if (m + 1 < kZBins) w[m] += h[m + 1];' 'w[m] += h[(m + 1) % kZBins];'
mutant vtx_pt_max eul_calc.cpp 'std::min<uint32_t>(t.pt, cfg.vtx_pt_max)' 't.pt'
mutant z0_sign eul_calc.cpp 't.z0 = int8_t(z >= 16 ? z - 32 : z);' 't.z0 = int8_t(z);'
mutant assoc_dz eul_calc.cpp '<= cfg.vtx_dz' '< cfg.vtx_dz'
mutant assoc_found eul_calc.cpp 'return v.found && ' 'return '
mutant assoc_match eul_calc.cpp 'return !cfg.assoc_match || associated(t, v, cfg);' 'return true;'
mutant assoc_iso eul_calc.cpp 'return !cfg.assoc_iso || associated(t, v, cfg);' 'return true;'
mutant best_tie eul_calc.cpp ' || (t.pt == tracks[best].pt && iso && !best_iso)' ''
mutant iso_p eul_calc.cpp 'uint32_t p = best >= 0 && in_iso_set(tracks[best], e, v, cfg) ? tracks[best].pt : 0;' \
  'uint32_t p = best >= 0 ? tracks[best].pt : 0;'
mutant iso_saturation eul_calc.cpp 'std::min<uint32_t>(sum, 32767)' 'std::min<uint32_t>(sum, 65535)'
mutant iso_qmin eul_calc.cpp 't.quality < cfg.iso_qmin' 't.quality <= cfg.iso_qmin'
mutant iso_equal eul_calc.cpp '64ull * s.rest <= uint64_t(cfg.iso_frac) * e.et' '64ull * s.rest < uint64_t(cfg.iso_frac) * e.et'
mutant iso_sel_bit eul_calc.cpp '(!((c.sel >> 3) & 1) || o.isolated)' '(!((c.sel >> 4) & 1) || o.isolated)'
mutant iso_pair_leg eul_calc.cpp 'o.isolated = e.valid && l.trk_iso[rank];' 'o.isolated = e.valid && (rank == 0 || l.trk_iso[rank]);'
mutant iso_word eul_model.cpp '(uint32_t(x.lists.trk_iso[i]) << 17)' '(uint32_t(x.lists.trk_iso[i]) << 16)'
mutant vtx_beat eul_model.cpp '(uint64_t(x.lists.vtx.bin & 31) << 24)' '(uint64_t(x.lists.vtx.bin & 31) << 23)'
mutant trk_vtx_mask eul_model.cpp 'info = {0xDF0303FF, 0x020003FF}' 'info = {0xFF0303FF, 0x020003FF}'
mutant bdt_equal eul_calc.cpp 'x[node.feature & 63] >= node.thr' 'x[node.feature & 63] > node.thr'
mutant bdt_children eul_calc.cpp 'n = 2 * n + 1 + d;' 'n = 2 * n + 2 - d;'
mutant bdt_high_index eul_calc.cpp 'x[node.feature & 63] >= node.thr' 'x[node.feature % 48] >= node.thr'
mutant bdt_invalid eul_calc.cpp '    if (!valid) return;
' ''
mutant bdt_feature_order eul_calc.cpp 'int f = 12 * list + 3 * entry;' 'int f = 12 * entry + 3 * list;'
mutant bdt_leaf_sign eul_calc.cpp 'sum += v >= 0x800 ? v - 0x1000 : v;' 'sum += v;'
mutant bdt_cond_equal eul_calc.cpp 'l.score >= int16_t(field(w, 5, 16))' 'l.score > int16_t(field(w, 5, 16))'
mutant bdt_cond_unsigned eul_calc.cpp 'l.score >= int16_t(field(w, 5, 16))' 'l.score >= int32_t(field(w, 5, 16))'
mutant bdt_reserved_node eul_model.cpp 'word % kTreeWords == kTreeNodes ? 0 : 0x3FFFFF' '0x3FFFFF'
mutant bdt_leaf_mask eul_model.cpp 'case 5: return 0xFFF;' 'case 5: return 0xFFFF;'
mutant bdt_copy eul_model.cpp 'banks_[active_bank_ ^ 1] = banks_[active_bank_];' \
  'banks_[active_bank_ ^ 1] = banks_[active_bank_];
      banks_[active_bank_ ^ 1].bdt_leaf = swap_saved_.bdt_leaf;'
mutant bdt_bank eul_model.cpp 'calc::Forest forest = b.forest();' 'calc::Forest forest = banks_[active_bank_].forest();'
mutant bdt_trig_en eul_model.cpp 'x.lists.score = calc::bdt_score(forest, x.features);' \
  'x.lists.score = x.tag.trig_en ? calc::bdt_score(forest, x.features) : int16_t(0);'
mutant bdt_beat eul_model.cpp 'rec.beat[28] = uint16_t(x.lists.score);' 'rec.beat[28] = uint64_t(int64_t(x.lists.score));'
mutant spy_arm_marker eul_model.cpp 'x.tag.start >= spy_arm_done_ + 2' 'x.tag.start >= spy_arm_done_ + 1'
mutant spy_disarm_cycle eul_model.cpp 'b >= spy_disarm_done_ + 2' 'b >= spy_disarm_done_ + 1'
mutant spy_start_zero eul_model.cpp '        if (x.tag.xnum == spy_start_) take();
' ''
mutant spy_missed eul_model.cpp '      if (x.tag.first)
        spy_.missed = true;
      else if' '      if'
mutant spy_count eul_model.cpp 'if (spy_.taken < spy_count_) {' 'if (spy_.taken <= spy_count_) {'
mutant spy_count_range eul_model.cpp 'count > uint32_t(kSpyEntries)' 'count > uint32_t(kSpyEntries) + 1'
mutant spy_capture_part eul_model.cpp 'spy_rows_[row][l] = x.lane_word[l][k];' \
  'spy_rows_[row][l] = x.taking_part[l] ? x.lane_word[l][k] : 0;'
mutant spy_playback_part eul_model.cpp 'x.part_used[l] = spy_part_[x.spy_slot][l];' 'x.part_used[l] = x.taking_part[l];'
mutant spy_side_mask eul_model.cpp '(uint64_t(wdata & 7) << 32)' '(uint64_t(wdata & 15) << 32)'
mutant spy_arm_disarm eul_model.cpp '    if (arm && disarm) {
      r.err = true;
    } else if (arm) {' '    if (arm) {'
mutant spy_window_armed eul_model.cpp 'state == SpyState::armed || state == SpyState::running || (write' \
  'state == SpyState::running || (write'
mutant spy_arm_setup eul_model.cpp 'SpyState state = spy_status_at(setup).state;
  bool busy' 'SpyState state = spy_.state;
  bool busy'
exit $survived
