#!/usr/bin/env python3
"""Recompute the loop model's results from a testbench log (+MODEL_LOG=FILE).

A second, plain-Python implementation of the loop engine steps, written from the
specification, so that a slip in the SystemVerilog model shows up as a mismatch.
Usage: model_check.py LOG
"""
import math
import sys

M64 = (1 << 64) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def floor_shift(value, k):
    return value >> k  # Python's >> on ints is the floor


ANGLES = [round(2**32 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(24)]
assert ANGLES[:4] == [536870912, 316933406, 167458907, 85004756] and ANGLES[23] == 81


def cordic(i_val, q_val):
    if i_val < 0:
        x, y, z = -4 * i_val, -4 * q_val, 1 << 31
    else:
        x, y, z = 4 * i_val, 4 * q_val, 0
    for i in range(24):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
        z %= 1 << 32
    return x, z


def gain(word, e):
    m = signed(word, 16)
    k = signed(word >> 16, 5)
    return m * e * (1 << k) if k >= 0 else (m * e) >> -k


def div(n, d):
    if d == 0:
        return 0
    q = min(abs(n) * 2**14 // d, 32767)
    return -q if n < 0 else q


def fold(a):
    return ((a + 2**30) % 2**31) - 2**30


LOG2T = [round(256 * math.log2(1 + f / 256)) for f in range(256)]


def lg(x):
    e = x.bit_length() - 1
    f = ((x << 8) >> e) - 256
    return 256 * e + LOG2T[f]


def lock(p, d, st, t, ns, e_p, correction, jump, bj_thr, handed_over, delta_14):
    """Lock supervisor of one dump; returns loop word 0, beat 15, the stop request and a forced step."""
    lock0, lock1 = p[14], p[15]
    k = min(lock0 & 15, 10)
    kp = min((lock0 >> 4) & 15, 8)
    pl_on, pl_off, confirm = (lock0 >> 8) & 255, (lock0 >> 16) & 255, (lock0 >> 24) & 255
    cl_on, cl_off, fl_thr, rj_limit = lock1 & 255, (lock1 >> 8) & 255, (lock1 >> 16) & 255, (lock1 >> 24) & 15
    loop2, loop3 = d["loop2"], d["loop3"]
    cn0_ofs = signed(loop2, 12)
    bit_len, bit_count, loss_limit = (loop2 >> 12) & 31, (loop2 >> 17) & 63, (loop2 >> 24) & 255
    fl_ratio, fl_skew = loop3 & 255, (loop3 >> 16) & 255
    track, ratio = d["track"], d["boc"]
    if d["first"] or not hasattr(st, "sp"):
        st.sp = st.sn = st.pf = 0
        st.pl = st.cl = 0
        st.lc = st.flc_e = st.flc_l = st.rj = st.ac = st.av = 0
        st.hist = [0] * 20
        st.bs = st.br = st.pv = st.ps = st.pe = st.po = 0
    elif handed_over:
        st.flc_e = st.flc_l = st.rj = st.ac = st.av = 0

    # C/N0
    power = (t[0][0] ** 2 + t[0][1] ** 2) << (2 * ns)
    noise = (t[7][0] ** 2 + t[7][1] ** 2) << (2 * ns)
    st.sp = st.sp - (st.sp >> k) + power
    st.sn = st.sn - (st.sn >> k) + noise
    assert st.sp < 2**64 and st.sn < 2**64
    big_d = st.sp - st.sn
    lg_sn = lg(st.sn) if st.sn > 0 else 0
    lg_d = lg(big_d) if big_d > 0 else 0
    dd, cn0 = 0, 0
    if st.sn > 0 and big_d > 0:
        dd = lg_d - lg_sn
        cn0 = max(0, min(1023, ((7706 * dd + 2**15) >> 16) + cn0_ofs))

    # phase lock
    st.pf = st.pf - (st.pf >> kp) + abs(e_p)
    m = st.pf >> (kp + 8)
    if st.fll:
        st.pl = 0
    elif not st.pl and m <= pl_on:
        st.pl = 1
    elif st.pl and m > pl_off:
        st.pl = 0

    # code lock
    if not st.cl and cn0 >= 10 * cl_on:
        st.cl = 1
    elif st.cl and cn0 < 10 * cl_off:
        st.cl = 0
    st.lc = 0 if st.cl else min(st.lc + 1, 4095)
    loss = loss_limit != 0 and st.lc >= 16 * loss_limit

    # false-lock monitor: both sides of the prompt in phase, taps 3 and 4 joining 5 and 6 in BJ
    detected = suspect = side_detect = False
    side = 5
    won = True
    if track in (1, 2):
        p2 = t[0][0] ** 2 + t[0][1] ** 2
        y = [abs(t[j][0] * t[0][0] + t[j][1] * t[0][1]) for j in range(8)]
        early, late = ((5,), (6,)) if track == 1 else ((3, 5), (4, 6))
        skew = 64 * (sum(y[j] for j in early) - sum(y[j] for j in late))
        hit_e = any(64 * y[j] > fl_ratio * p2 for j in early) or (fl_skew != 0 and skew > fl_skew * p2)
        hit_l = any(64 * y[j] > fl_ratio * p2 for j in late) or (fl_skew != 0 and -skew > fl_skew * p2)
        st.flc_e = min(st.flc_e + 1, 255) if hit_e else max(st.flc_e - 1, 0)
        st.flc_l = min(st.flc_l + 1, 255) if hit_l else max(st.flc_l - 1, 0)
        m = max(st.flc_e, st.flc_l)
        side = 5 if st.flc_e >= st.flc_l else 6
        side_detect = fl_thr != 0 and m >= fl_thr and not d["commit"] and not correction and not jump
        side_suspect = fl_thr != 0 and m >= (fl_thr + 1) >> 1
        won = not (hit_e or hit_l) and st.cl == 1
        if track == 1:
            detected, suspect = side_detect, side_suspect
            won = won and -4096 < delta_14 < 4096
        else:
            half = (bj_thr + 1) >> 1
            detected = bool(jump) or side_detect
            suspect = bool(jump) or side_suspect or (bj_thr != 0 and (st.early >= half or st.late >= half))
    else:
        st.flc_e = st.flc_l = 0

    # re-jump and stop; the side taps force their re-jump
    stop = stop_rj = rejump = 0
    forced = None
    if detected and rj_limit != 0 and st.rj >= rj_limit:
        stop = stop_rj = 1
    elif detected:
        rejump = 1
        st.rj = min(st.rj + 1, 15)
        st.flc_e = st.flc_l = 0
        if side_detect:
            c = max(-2**49, min(2**49, d["ofs"][side] << 40))
            forced = (c & M64, (ratio * c) & M64 if track == 1 else 0)
            if track == 2:
                st.early = st.late = 0
    if loss:
        stop = 1

    # ambiguity, watched on side-tap evidence in the BOC tracking modes and on BPSK
    watched = (track in (1, 2) and fl_thr != 0) or (track == 0 and ratio == 0)
    cleared = bool(d["first"] or handed_over or jump or correction or rejump or suspect)
    if cleared or not watched:
        st.av = st.ac = 0
    else:
        st.ac = min(st.ac + 1, 1023) if won else max(st.ac - 1, 0)
        if st.ac >= 4 * confirm:
            if not st.av:
                st.rj = 0
            st.av = 1

    # bit synchronization
    negative = 1 if d["taps"][0][0] < 0 else 0
    if (2 <= bit_len <= 20 and not st.bs and st.pv and not d["first"] and not d["short"]
            and d["epoch"] % 256 == (st.pe + 1) % 256 and st.po < bit_len and st.pl):
        if negative != st.ps:
            st.hist[st.po] = min(st.hist[st.po] + 1, 63)
            if bit_count != 0 and st.hist[st.po] >= bit_count:
                st.bs, st.br = 1, st.po
    st.pv = 0 if d["short"] else 1
    st.ps = negative
    st.pe = d["epoch"] % 256
    st.po = d["ovl"]

    word0 = cn0 | (st.pl << 10) | (st.cl << 11) | ((1 - st.fll) << 12) | (st.av << 13) | (int(suspect) << 14) | \
        (st.bs << 15)
    flags = stop | (int(loss) << 1) | (int(detected) << 2) | (rejump << 3) | (int(cleared) << 4) | \
        (int(won) << 5) | (int(forced is not None) << 6)
    # The symbol search is never armed here, so MF and MS stay 0
    beat = st.pf | (st.flc_e << 24) | (st.rj << 32) | (st.lc << 36) | (st.ac << 48) | \
        (flags << 64) | (st.flc_l << 72) | (lg_sn << 80) | (lg_d << 96) | (st.br << 112)
    return word0, beat, stop, forced



class Channel:
    pass


def fresh(fll, track, wide):
    st = Channel()
    st.fll, st.count, st.w1, st.w2, st.u, st.v, st.f = fll, 0, 0, 0, 0, 0, 0
    st.early = st.late = 0
    st.prev = None
    st.sf = wide * 2**16
    st.track = track
    return st


def process(prof, states, d):
    w0, w1 = d["loop0"], d["loop1"]
    p = prof[w0 & 7]
    fll_pullin, norm, four = (w0 >> 3) & 1, (w0 >> 4) & 1, (w0 >> 5) & 1
    adapt, order3, order2, de_corr = (w0 >> 6) & 1, (w0 >> 7) & 1, (w0 >> 8) & 1, (w0 >> 9) & 1
    aid_code, aid_shift = w1 & 0xFFFF, (w1 >> 16) & 0xF
    fll_thr, fll_count = p[10] & 0xFFFF, (p[10] >> 16) & 0xFF
    alpha, beta = p[11] & 0xFFFF, (p[11] >> 16) & 0xFFFF
    narrow, step_log2 = p[12] & 0x7FF, (p[12] >> 16) & 7
    bj_thr = p[13] & 0xFF
    track, ctrl, ratio = d["track"], d["ctrl"], d["boc"]
    taps, ofs = d["taps"], d["ofs"]
    wide = min(abs(ofs[1]), 2047)

    handed_over = False
    if d["first"]:
        st = fresh(fll_pullin, track, wide)
    else:
        st = states[d["ch"]]
        if track != st.track:
            handed_over = True
            if track == 1:
                st.v, st.f, st.sf = sat(ratio * st.u, 48), 0, wide * 2**16
            if track == 2:
                st.early = st.late = 0
            st.track = track

    mags, angles = zip(*(cordic(i, q) for i, q in taps))
    theta = angles[0]
    ns = max(0, mags[0].bit_length() - 17)
    t = [(sat(i >> ns, 16), sat(q >> ns, 16)) for i, q in taps]
    p0 = t[0]
    power = p0[0] ** 2 + p0[1] ** 2

    e_p = fold(theta) >> 15
    had_prev = st.prev is not None
    e_f = (fold((theta - st.prev) % 2**32) >> 15) if had_prev else 0
    st.prev = theta

    def dot(a, b, scale):
        return div((a[0] - b[0]) * p0[0] + (a[1] - b[1]) * p0[1], scale * power)

    def add(a, b):
        return (a[0] + b[0], a[1] + b[1])

    d_code = d_sc = 0
    if track == 1 and four:
        if norm:
            ea, la = mags[1] + mags[2], mags[3] + mags[4]
            es, ls = mags[1] + mags[3], mags[2] + mags[4]
            d_code, d_sc = div(ea - la, ea + la), div(es - ls, es + ls)
        else:
            d_code = dot(add(t[1], t[2]), add(t[3], t[4]), 2)
            d_sc = dot(add(t[1], t[3]), add(t[2], t[4]), 2)
    else:
        d_code = div(mags[1] - mags[2], mags[1] + mags[2]) if norm else dot(t[1], t[2], 1)
        if track == 1:
            d_sc = div(mags[3] - mags[4], mags[3] + mags[4]) if norm else dot(t[3], t[4], 1)

    if st.fll:
        st.w1 = sat(st.w1 + gain(p[3], e_f), 48)
        st.w2 = 0
        r_c = st.w1
        if had_prev:
            st.count = min(st.count + 1, 255) if abs(e_f) <= fll_thr else 0
        if st.count >= fll_count:
            st.fll = 0
    else:
        if order3:
            st.w2 = sat(st.w2 + gain(p[2], e_p) + gain(p[5], e_f), 48)
            st.w1 = sat(st.w1 + st.w2 + gain(p[1], e_p) + gain(p[4], e_f), 48)
        else:
            st.w1 = sat(st.w1 + gain(p[1], e_p) + gain(p[4], e_f), 48)
        r_c = sat(st.w1 + gain(p[0], e_p), 48)

    a_k = (r_c * aid_code) >> (16 + aid_shift)
    a_s = sat(ratio * a_k, 48)

    if order2:
        st.u = sat(st.u + gain(p[7], d_code), 48)
        r_k = sat(a_k + st.u + gain(p[6], d_code), 48)
    else:
        r_k = sat(a_k + gain(p[6], d_code), 48)
    if track == 1:
        if order2:
            st.v = sat(st.v + gain(p[9], d_sc), 48)
            r_s = sat(a_s + st.v + gain(p[8], d_sc), 48)
        else:
            r_s = sat(a_s + gain(p[8], d_sc), 48)
    else:
        r_s, st.v = 0, 0

    c_pos, s_pos = d["code"], d["sc"]
    c_ext = (((d["epoch"] * d["len"] + (c_pos >> 48)) % 2**16) << 48) + (c_pos & ((1 << 48) - 1))
    delta = signed((s_pos - ratio * c_ext) & M64, 64)
    n = (delta + 2**47) >> 48
    rho = ((delta - n * 2**48) & M64) if ratio > 0 else 0
    delta_14 = sat((delta + 2**33) >> 34, 16)
    commit = d["commit"]

    correction, sc_step = 0, 0
    if track == 1:
        st.f = sat(st.f + (delta_14 - (st.f >> 16)) * alpha, 32)
        if de_corr and not commit and abs(st.f >> 16) >= 2**13:
            correction, sc_step = 1, (-delta) & M64
            st.f, st.sf = 0, wide * 2**16
    else:
        st.f = 0

    spacing_en, spacing = 0, 0
    if track == 1 and adapt:
        if not correction:
            st.sf = st.sf + (narrow - (st.sf >> 16)) * beta
        q = st.sf >> 16
        spacing = narrow if q <= narrow else narrow + (((q - narrow) >> step_log2) << step_log2)
        spacing_en = 1

    jump, code_step = 0, 0
    if track == 2:
        if mags[3] > mags[0] and mags[3] >= mags[4]:
            st.early, st.late = min(st.early + 1, 255), max(st.late - 1, 0)
        elif mags[4] > mags[0]:
            st.late, st.early = min(st.late + 1, 255), max(st.early - 1, 0)
        else:
            st.early, st.late = max(st.early - 1, 0), max(st.late - 1, 0)
        limit = 2**49
        if bj_thr and not commit and st.early >= bj_thr:
            jump, code_step = 1, max(-limit, min(limit, ofs[3] << 40)) & M64
        elif bj_thr and not commit and st.late >= bj_thr:
            jump, code_step = 1, max(-limit, min(limit, ofs[4] << 40)) & M64
        if jump:
            st.early = st.late = 0
    else:
        st.early = st.late = 0

    vector = ctrl == 1
    if vector:
        st.w1 = st.w2 = st.u = st.v = 0
    word0, beat, stop, forced = lock(p, d, st, t, ns, e_p, correction, jump, bj_thr, handed_over,
                                     delta_14)
    if forced is not None:
        code_step, sc_step = forced
    states[d["ch"]] = st

    m48 = (1 << 48) - 1
    step_en = (jump or correction or forced is not None) and not vector
    upd = [1, int(step_en), 0 if vector else r_c & m48, 0 if vector else r_k & m48,
           0 if vector else r_s & m48, 0, 0 if vector else code_step, 0 if vector else sc_step,
           spacing_en, spacing & 0x7FF, stop]
    # The record reports the steps as decided, the update sends them only outside vector control
    out = [rho, d_code, d_sc, e_p, e_f, r_c & m48, r_k & m48, r_s & m48, theta, delta_14,
           signed(st.f, 32), st.early, st.late, st.count, st.fll, jump, correction, spacing_en,
           int(vector), spacing & 0x7FF, st.sf & 0xFFFFFFFF, ns, code_step, sc_step] + list(mags) + \
        [word0, beat]
    return upd, out


def main():
    prof = [[0] * 16 for _ in range(8)]
    states = {}
    checked = bad = 0
    lines = open(sys.argv[1]).read().split("\n")
    k = 0
    while k < len(lines):
        f = lines[k].split()
        k += 1
        if not f:
            continue
        if f[0] == "R":
            prof = [[0] * 16 for _ in range(8)]
            states = {}
        elif f[0] == "P":
            index, data = int(f[1]), int(f[2], 16)
            word = index % 16
            mask = {10: 0xFFFFFF, 11: 0xFFFFFFFF, 12: 0x707FF, 13: 0xFF, 14: 0xFFFFFFFF,
                    15: 0xFFFFFFFF}.get(word, 0x1FFFFF)
            prof[index // 16][word] = data & mask
        elif f[0] == "D":
            v = [int(x) for x in f[1:7]]
            d = dict(ch=v[0], first=v[1], track=v[2], ctrl=v[3], boc=v[5],
                     loop0=int(f[7], 16), loop1=int(f[8], 16), code=int(f[9], 16), sc=int(f[10], 16),
                     epoch=int(f[11]), len=int(f[12]), commit=int(f[13]), loop2=int(f[14], 16),
                     loop3=int(f[15], 16), short=int(f[16]), ovl=int(f[17]))
            nums = [int(x) for x in f[18:]]
            d["taps"] = [(nums[2 * j], nums[2 * j + 1]) for j in range(8)]
            d["ofs"] = nums[16:24]
            u_line = lines[k].split()
            l_line = lines[k + 1].split()
            k_line = lines[k + 2].split()
            k += 3
            upd, out = process(prof, states, d)
            got_u = [int(u_line[1]), int(u_line[2])] + [int(x, 16) for x in u_line[3:9]] + \
                [int(u_line[9]), int(u_line[10]), int(u_line[11])]
            got_l = [int(l_line[1], 16)] + [int(x) for x in l_line[2:6]] + \
                [int(x, 16) for x in l_line[6:10]] + [int(x) for x in l_line[10:21]] + \
                [int(l_line[21], 16), int(l_line[22])] + [int(x, 16) for x in l_line[23:25]] + \
                [int(x) for x in l_line[25:33]] + [int(k_line[1], 16), int(k_line[2], 16)]
            checked += 1
            if got_u != upd or got_l != out:
                bad += 1
                if bad <= 10:
                    print(f"dump {checked} channel {d['ch']}: model differs")
                    print("  update  SV", got_u)
                    print("          py", upd)
                    names = ["rho", "D_code", "D_sc", "e_p", "e_f", "r_c", "r_k", "r_s", "theta",
                             "delta_14", "F", "early", "late", "count", "fll", "jump", "corr",
                             "spacing_en", "vector", "spacing", "SF", "ns", "code step", "sc step"] + \
                        [f"M{j}" for j in range(8)] + ["word0", "lock beat"]
                    for name, a, b in zip(names, got_l, out):
                        if a != b:
                            print(f"  {name}: SV {a} py {b}")
    print(f"{checked} dumps recomputed, {bad} differ")
    sys.exit(1 if bad or checked == 0 else 0)


if __name__ == "__main__":
    main()
