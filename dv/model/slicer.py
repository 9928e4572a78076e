from model.constellation import MODULATIONS, outer_level
from model.fixed import sat, trunc


def slice_point(q_i, q_q, mod):
    """Decision (a_I, a_Q) as odd levels and error (e_I, e_Q)."""
    level = outer_level(mod)
    corner = MODULATIONS[mod][2]
    a_i = max(-level, min(level, 2 * trunc(q_i, 10) + 1))
    a_q = max(-level, min(level, 2 * trunc(q_q, 10) + 1))

    # Removed corner of a cross constellation
    if corner is not None and abs(a_i) > corner and abs(a_q) > corner:
        m_i, m_q = abs(q_i), abs(q_q)
        if m_i < m_q or (m_i == m_q and q_i < 0):
            a_i = corner if a_i > 0 else -corner
        else:
            a_q = corner if a_q > 0 else -corner

    return (a_i, a_q), (sat(q_i - 512 * a_i, 16), sat(q_q - 512 * a_q, 16))
