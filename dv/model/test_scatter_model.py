"""Self-tests of the scatter model: a scalar re-implementation and hand-worked examples."""

import numpy as np
import pytest

import asw_model as model
import asw_scatter_model as scatter

EMPTY = scatter.EMPTY_WORD


def signed12(value: int) -> int:
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


def scalar_scatter(words, phase, depth=None):
    """One splat at a time in source raster order, then the row fill and the fill between rows, on Python integers."""
    rows, columns = words.shape
    grid = [[None] * columns for _ in range(rows)]
    for by in range(rows):
        for bx in range(columns):
            word = int(words[by, bx])
            sx = min((signed12(word) * phase + 128) >> 8, 2047)
            sy = min((signed12(word >> 12) * phase + 128) >> 8, 2047)
            dx = (128 * bx + 64 + sx) >> 7
            dy = (128 * by + 64 + sy) >> 7
            if not (0 <= dx < columns and 0 <= dy < rows):
                continue
            near = 0 if depth is None else int(depth[by, bx])
            old = grid[dy][dx]
            if old is None:
                grid[dy][dx] = (sx, sy, near)
                continue
            motion = abs(sx) + abs(sy)
            old_motion = abs(old[0]) + abs(old[1])
            if depth is not None and near < old[2]:
                grid[dy][dx] = (sx, sy, near)
            elif (depth is None or near == old[2]) and motion > old_motion:
                grid[dy][dx] = (sx, sy, near)

    # Row fill, keeping the depth of the entry a hole takes
    filled = []
    for dy in range(rows):
        before = list(grid[dy])
        entries = []
        index = 0
        while index < columns:
            if before[index] is not None:
                entries.append(before[index] + (0,))
                index += 1
                continue
            end = index
            while end < columns and before[end] is None:
                end += 1
            left = before[index - 1] if index > 0 else None
            right = before[end] if end < columns else None
            pick = None
            if end - index <= scatter.FILL_REACH and (left or right):
                if left is None or right is None:
                    pick = left or right
                elif depth is not None:
                    pick = right if right[2] > left[2] else left
                else:
                    pick = right if abs(right[0]) + abs(right[1]) < abs(left[0]) + abs(left[1]) else left
            for _ in range(index, end):
                entries.append(pick + (0x40,) if pick else None)
            index = end
        filled.append(entries)

    # Fill between rows from the row-filled neighbours above and below
    out = np.zeros((rows, columns), dtype=np.uint32)
    for dy in range(rows):
        for dx in range(columns):
            entry = filled[dy][dx]
            if entry is None:
                upper = filled[dy - 1][dx] if dy > 0 else None
                lower = filled[dy + 1][dx] if dy + 1 < rows else None
                pick = upper or lower
                if upper and lower:
                    if depth is not None:
                        pick = lower if lower[2] > upper[2] else upper
                    else:
                        pick = lower if abs(lower[0]) + abs(lower[1]) < abs(upper[0]) + abs(upper[1]) else upper
                entry = (pick[0], pick[1], pick[2], 0x40) if pick else (0, 0, 0, 0x80)
            sx, sy, _, flags = entry
            out[dy, dx] = (sx & 0xFFF) | ((sy & 0xFFF) << 12) | (flags << 24)
    return out


def field(vectors, flags=0):
    """Field words from a rows x columns x 2 list of (vx, vy) in 1/16 pixel."""
    array = np.asarray(vectors, dtype=np.int64)
    return model.pack_field(array[..., 0], array[..., 1], np.full(array.shape[:2], flags))


def word(sx, sy, flags=0):
    return int(scatter.pack(sx, sy, flags))


# Scalar against vectorised


@pytest.mark.parametrize("seed", range(40))
def test_scalar_matches_vectorised(seed):
    rng = np.random.default_rng(seed)
    rows, columns = rng.integers(1, 24, 2)
    reach = int(rng.choice([16, 200, 2048]))
    vectors = np.clip(rng.integers(-reach, reach + 1, (rows, columns, 2)), -2048, 2047)
    if seed % 4 == 0:
        # Few distinct magnitudes, so equal splats are frequent
        vectors = rng.choice([-128, -64, 0, 64, 128], (rows, columns, 2))
    words = field(vectors, 0xA5)
    if seed % 5 == 1:
        # Components of -2048, which phase -256 scales to the held 2047
        vectors = np.where(rng.random((rows, columns, 2)) < 0.3, -2048, vectors)
    phase = int(rng.choice([-256, -255, -128, -1, 0, 1, 77, 128, 200, 255, 256]))
    if seed % 5 == 1:
        phase = -256
    depth = None if seed % 3 == 0 else rng.integers(0, 4 if seed % 2 else 1 << 16, (rows, columns))
    np.testing.assert_array_equal(scatter.scatter(words, phase, depth), scalar_scatter(words, phase, depth))


def test_scalar_matches_on_eye_rows():
    rng = np.random.default_rng(7)
    vectors = rng.integers(-2047, 2048, (40, 270, 2))
    words = field(vectors)
    depth = rng.integers(0, 1 << 16, (40, 270))
    np.testing.assert_array_equal(scatter.scatter(words, 181, depth), scalar_scatter(words, 181, depth))
    np.testing.assert_array_equal(scatter.scatter(words, -97), scalar_scatter(words, -97))


# Phase scaling and destination block


def test_scale_rounds_half_up():
    assert scatter.scale(17, 128) == 9
    assert scatter.scale(-17, 128) == -8
    assert scatter.scale(1, 128) == 1
    assert scatter.scale(-1, 128) == 0
    assert scatter.scale(-3, 128) == -1
    assert scatter.scale(2047, 256) == 2047
    assert scatter.scale(-2048, 256) == -2048
    assert scatter.scale(-2048, -256) == 2047
    assert scatter.scale(-2047, -256) == 2047
    assert scatter.scale(2047, -256) == -2047
    assert scatter.scale(1000, 0) == 0


def test_destination_block_edges():
    assert scatter.destination(63, 2) == 2
    assert scatter.destination(64, 2) == 3
    assert scatter.destination(-64, 2) == 2
    assert scatter.destination(-65, 2) == 1
    assert scatter.destination(-65, 0) == -1


def test_splats_land_within_the_row_reach():
    # Every component and phase, so a row is final once the source row ROW_REACH below it is done
    vector, phase = np.meshgrid(np.arange(-2048, 2048), np.arange(-256, 257), indexing="ij")
    moved = scatter.destination(scatter.scale(vector, phase), 0)
    assert moved.min() == -scatter.ROW_REACH and moved.max() == scatter.ROW_REACH


def test_phase_zero_keeps_blocks_in_place():
    rng = np.random.default_rng(3)
    words = model.pack_field(rng.integers(-2047, 2048, (5, 6)), rng.integers(-2047, 2048, (5, 6)), 0xFF)
    np.testing.assert_array_equal(scatter.scatter(words, 0), np.zeros((5, 6), dtype=np.uint32))


def test_phase_full_and_negative():
    # One block moves right by 8 pixels at phase 256 and left by 4 pixels at phase -128
    words = field([[[0, 0], [128, 0], [0, 0], [0, 0]]])
    out = scatter.scatter(words, 256)
    assert out.tolist() == [[0, word(0, 0, 0x40), word(128, 0), 0]]
    out = scatter.scatter(words, -128)
    assert out.tolist() == [[0, word(-64, 0), 0, 0]]


def test_splat_outside_field_is_dropped():
    words = field([[[-16 * 5, 0], [0, 0], [0, 0]],
                   [[0, 0], [0, 0], [0, 16 * 9]]])
    grid = scatter.splat(words, 256)
    assert grid.valid.tolist() == [[False, True, True], [True, True, False]]
    assert grid.source[0, 1] == 1 and grid.source[1, 0] == 3


# Collisions


def test_depth_nearer_wins_over_faster():
    words = field([[[0, 0], [-128, 0]]])
    depth = np.array([[5, 9]])
    # Block 1's own entry is an edge run of one and takes the only neighbour
    assert scatter.scatter(words, 256, depth).tolist() == [[word(0, 0), word(0, 0, 0x40)]]
    depth = np.array([[9, 5]])
    assert scatter.scatter(words, 256, depth).tolist() == [[word(-128, 0), word(-128, 0, 0x40)]]


def test_equal_depth_faster_wins():
    words = field([[[16, 0], [-128, 0]]])
    depth = np.array([[7, 7]])
    assert scatter.scatter(words, 256, depth)[0, 0] == word(-128, 0)


def test_without_depth_faster_wins_whatever_depth():
    words = field([[[16, 0], [-128, 0]]])
    assert scatter.scatter(words, 256)[0, 0] == word(-128, 0)
    words = field([[[-16, 0], [-100, 0]]])
    assert scatter.scatter(words, 256).tolist() == [[word(-100, 0), word(-100, 0, 0x40)]]


def test_equal_splats_first_in_raster_order_wins():
    # Blocks 0 and 2 of row 0 both land on block 1 with |sx| + |sy| = 64
    words = field([[[64, 0], [0, 0], [-64, 0]]])
    grid = scatter.splat(words, 256)
    assert grid.source[0, 1] == 0 and grid.sx[0, 1] == 64
    # Row 0 lands on row 1 and beats row 2's equal splat, though row 2's block is further left
    words = field([[[0, 0], [0, 64], [0, 0]],
                   [[0, 0], [0, 0], [0, 0]],
                   [[64, -64], [0, 0], [0, 0]]])
    grid = scatter.splat(words, 256, np.zeros((3, 3), dtype=np.int64))
    assert grid.sy[1, 1] == 64 and grid.source[1, 1] == 1


def test_full_tie_keeps_first_with_depth():
    words = field([[[64, 0], [0, 0], [-64, 0]]])
    depth = np.array([[3, 1, 3]])
    # The middle block is nearer and stays; the two equal splats lose to it
    assert scatter.scatter(words, 256, depth)[0, 1] == word(0, 0)
    depth = np.array([[3, 8, 3]])
    assert scatter.scatter(words, 256, depth)[0, 1] == word(64, 0)


# Hole fill


def row_of(vectors):
    """One-row field of small vectors (vx, vy) that keep every block in place at phase 256."""
    return field([[list(vector) for vector in vectors]])


def test_runs_of_one_to_four_are_filled_and_five_stay_empty():
    for length in range(1, 7):
        grid = scatter.splat(row_of([(1, 1)] + [(0, 0)] * length + [(2, 2)]), 256)
        grid.valid[0, 1:1 + length] = False
        _, _, flags = scatter.fill(grid, False)
        expected = 0x40 if length <= 4 else 0x80
        assert flags[0, 1:1 + length].tolist() == [expected] * length, f"run of {length}"


def test_background_neighbour_without_depth_is_slower():
    grid = scatter.splat(row_of([(5, 0), (0, 0), (0, 0), (3, 0)]), 256)
    grid.valid[0, 1:3] = False
    sx, _, flags = scatter.fill(grid, False)
    assert sx[0].tolist() == [5, 3, 3, 3] and flags[0].tolist() == [0, 0x40, 0x40, 0]
    grid.sx[0, 3] = -5
    sx, _, _ = scatter.fill(grid, False)
    assert sx[0, 1] == 5, "equal motion takes the left neighbour"


def test_background_neighbour_with_depth_is_farther():
    grid = scatter.splat(row_of([(1, 0), (0, 0), (9, 0)]), 256, np.array([[10, 0, 20]]))
    grid.valid[0, 1] = False
    sx, _, _ = scatter.fill(grid, True)
    assert sx[0, 1] == 9, "larger depth wins even though it moves more"
    grid.depth[0, 2] = 5
    sx, _, _ = scatter.fill(grid, True)
    assert sx[0, 1] == 1


def test_equal_depth_neighbours_take_the_left_one():
    # The left neighbour moves more, and is still taken, because motion does not break a depth tie
    grid = scatter.splat(row_of([(9, 0), (0, 0), (1, 0)]), 256, np.array([[4, 0, 4]]))
    grid.valid[0, 1] = False
    assert scatter.fill(grid, True)[0][0, 1] == 9
    grid.sx[0, 0], grid.sx[0, 2] = 1, 9
    assert scatter.fill(grid, True)[0][0, 1] == 1


def test_edge_runs_take_their_only_neighbour():
    grid = scatter.splat(row_of([(0, 0)] * 4 + [(7, 3)] + [(0, 0)] * 3 + [(4, 4)] + [(0, 0)] * 5), 256)
    grid.valid[0, [0, 1, 2, 3, 5, 6, 7, 9, 10, 11, 12, 13]] = False
    sx, sy, flags = scatter.fill(grid, False)
    assert flags[0].tolist() == [0x40] * 4 + [0] + [0x40] * 3 + [0] + [0x80] * 5
    assert sx[0, :4].tolist() == [7] * 4 and sy[0, :4].tolist() == [3] * 4
    assert sx[0, 5:8].tolist() == [4] * 3, "the interior run takes the slower right neighbour"
    assert sx[0, 9:].tolist() == [0] * 5


def test_fills_use_the_row_before_filling():
    # Two runs share the middle entry, and a filled entry never serves as a neighbour
    grid = scatter.splat(row_of([(8, 0), (0, 0), (2, 0), (0, 0), (0, 0), (6, 0)]), 256)
    grid.valid[0, [1, 3, 4]] = False
    sx, _, flags = scatter.fill(grid, False)
    assert sx[0].tolist() == [8, 2, 2, 2, 2, 6]
    assert flags[0].tolist() == [0, 0x40, 0, 0x40, 0x40, 0]


def test_row_without_valid_entry_is_left_to_the_fill_between_rows():
    # Every block of a 3x3 field moves down by one block row, so row 0 is empty after its row fill
    words = field([[[0, 128]] * 3] * 3, 0x11)
    grid = scatter.splat(words, 256)
    assert scatter.row_fill(grid, False)[3][0].tolist() == [0x80] * 3
    out = scatter.scatter(words, 256)
    assert out[0].tolist() == [word(0, 128, 0x40)] * 3
    assert out[1:].tolist() == [[word(0, 128)] * 3] * 2


# Fill between rows


def grid_of(rows, columns, entries, depth=None):
    """Grid with the given entries (row, column) -> (sx, sy) valid and every other entry empty."""
    grid = scatter.splat(field(np.zeros((rows, columns, 2), dtype=np.int64)), 256,
                         None if depth is None else np.asarray(depth))
    grid.valid[:] = False
    for (row, column), (sx, sy) in entries.items():
        grid.valid[row, column] = True
        grid.sx[row, column], grid.sy[row, column] = sx, sy
    return grid


def test_single_empty_row_of_an_expanding_field_is_closed():
    # A field expanding by 1.25 about its centre row leaves single empty destination rows
    rows, columns = 24, 6
    vectors = np.zeros((rows, columns, 2), dtype=np.int64)
    vectors[..., 1] = (np.arange(rows)[:, None] * 128 + 64 - rows * 64) // 4
    words = field(vectors)
    grid = scatter.splat(words, 256)
    empty_rows = [row for row in range(rows) if not grid.valid[row].any()]
    assert empty_rows, "the expansion leaves empty rows"
    assert all(row + 1 not in empty_rows for row in empty_rows), "the empty rows are single"
    out = scatter.scatter(words, 256)
    assert not np.any(out >> 24 == 0x80)
    for row in empty_rows:
        assert np.all(out[row] >> 24 == 0x40)
    np.testing.assert_array_equal(out, scalar_scatter(words, 256))


def test_between_rows_example_of_the_specification():
    # One column without depth: row 5 takes (0, 8) from row 6 because it moves less than (16, 0)
    grid = grid_of(8, 1, {(4, 0): (16, 0), (6, 0): (0, 8)})
    sx, sy, flags = scatter.fill(grid, False)
    assert (sx[5, 0], sy[5, 0], flags[5, 0]) == (0, 8, 0x40)


def test_first_and_last_rows_have_one_neighbour():
    grid = grid_of(4, 2, {(1, 0): (3, 1), (1, 1): (3, 1), (2, 0): (5, 2), (2, 1): (5, 2)})
    sx, sy, flags = scatter.fill(grid, False)
    assert sx[0].tolist() == [3, 3] and sy[0].tolist() == [1, 1] and flags[0].tolist() == [0x40, 0x40]
    assert sx[3].tolist() == [5, 5] and sy[3].tolist() == [2, 2] and flags[3].tolist() == [0x40, 0x40]


def test_between_rows_without_depth_takes_the_slower_and_the_upper_on_a_tie():
    grid = grid_of(3, 1, {(0, 0): (9, 0), (2, 0): (0, 4)})
    sx, sy, flags = scatter.fill(grid, False)
    assert (sx[1, 0], sy[1, 0], flags[1, 0]) == (0, 4, 0x40)
    grid = grid_of(3, 1, {(0, 0): (-3, 2), (2, 0): (5, 0)})
    sx, sy, _ = scatter.fill(grid, False)
    assert (sx[1, 0], sy[1, 0]) == (-3, 2), "equal motion takes the upper entry"


def test_between_rows_with_depth_takes_the_larger_code_and_the_upper_on_equal_codes():
    grid = grid_of(3, 1, {(0, 0): (1, 0), (2, 0): (30, 0)}, depth=[[100], [0], [200]])
    grid.depth[:] = [[100], [0], [200]]
    assert scatter.fill(grid, True)[0][1, 0] == 30, "the farther entry wins although it moves more"
    grid.depth[2, 0] = 50
    assert scatter.fill(grid, True)[0][1, 0] == 1
    grid.depth[2, 0] = 100
    assert scatter.fill(grid, True)[0][1, 0] == 1, "equal codes take the upper entry, whatever the motion"


def test_between_rows_uses_neighbours_after_their_row_fill_only():
    # Row 1 is closed by its row fill from its one splat; its filled entries carry that splat's depth
    grid = grid_of(3, 3, {(0, 0): (4, 0), (0, 1): (4, 0), (0, 2): (4, 0), (1, 0): (7, 0)},
                  depth=np.zeros((3, 3), dtype=np.int64))
    grid.depth[0] = 10
    grid.depth[1, 0] = 60
    sx, _, flags = scatter.fill(grid, True)
    assert flags[1].tolist() == [0, 0x40, 0x40]
    assert sx[2].tolist() == [7, 7, 7], "row 2 takes row 1 as row-filled, depth 60"
    assert flags[2].tolist() == [0x40] * 3

    # Rows 1 and 2 both empty: row 1 takes row 0, and row 2 has no filled neighbour of its own
    grid = grid_of(4, 2, {(0, 0): (2, 0), (0, 1): (2, 0)})
    sx, _, flags = scatter.fill(grid, False)
    assert flags[1].tolist() == [0x40, 0x40] and sx[1].tolist() == [2, 2]
    assert flags[2].tolist() == [0x80, 0x80], "a row filled between rows is no neighbour"
    assert flags[3].tolist() == [0x80, 0x80]


def test_entry_still_empty_keeps_bit_7_and_a_zero_vector():
    grid = grid_of(5, 8, {(0, 0): (3, 3), (4, 7): (5, 5)})
    out = scatter.pack(*scatter.fill(grid, False))
    assert out[2].tolist() == [EMPTY] * 8
    assert out[1, 0] == word(3, 3, 0x40) and out[1, 1] == EMPTY
    assert out[3, 7] == word(5, 5, 0x40)


def test_empty_word_and_flags():
    assert EMPTY == 0x8000_0000
    assert word(-1, 1, 0x40) == 0x4000_1FFF


def test_held_component_is_stored_as_2047():
    words = field([[[-2048, -2048]] + [[0, 0]] * 16] * 17)
    assert scatter.held(words, -256) == 2 * 17
    assert scatter.held(words, 256) == 0
    out = scatter.scatter(words, -256)
    # Block (0, 0) moves 16 blocks right and 16 down, and stores 0x7FF in both components
    assert out[16, 16] == word(2047, 2047) == 0x007F_F7FF


def test_held_component_moves_no_more_than_2047():
    # Both splats land on one entry with motion 2047 + 65, so the first in raster order stays
    vectors = np.zeros((3, 17, 2), dtype=np.int64)
    vectors[0, 0] = (-2047, -65)
    vectors[2, 0] = (-2048, 65)
    out = scatter.scatter(field(vectors), -256)
    assert out[1, 16] == word(2047, 65)
    assert scatter.scatter(field(vectors), -256, np.ones((3, 17), dtype=np.int64))[1, 16] == word(2047, 65)


# Memory images and descriptor


def test_depth_words_little_endian_halves():
    depth = np.array([[0x1111, 0x2222, 0x3333]])
    words = scatter.depth_words(depth, 256)
    assert words[:2].tolist() == [0x2222_1111, 0x0000_3333]
    assert len(words) == 64


def test_descriptor_fields():
    job = scatter.ScatterJob(columns=270, rows=16, phase=-256, src_base=0x1_0000_0100, src_pitch=0x500,
                             dst_base=0x2000, dst_pitch=0x500, depth_base=0x3000, depth_pitch=0x300,
                             depth_enable=True, wait=True, wait_value=2, deadline=(5 << 32) | 9)
    words = job.words()
    assert words[0] == 3 | 0x10 | 0x20
    assert words[1] == 2 and words[2] == 9 and words[3] == 5
    assert words[8] == 270 | (16 << 16)
    assert words[9] == 0x300 | (1 << 16)
    assert words[10:13] == [0x100, 1, 0x500]
    assert words[13:16] == [0x3000, 0, 0x300]
    assert words[16:19] == [0x2000, 0, 0x500]


# Top-level cases


def scatter_cases():
    import json

    import gen_case

    for name in gen_case.case_names(ci_only=True):
        params = json.loads((gen_case.CASE_DIR / f"{name}.json").read_text())
        if "scatter_contexts" in params:
            yield name, params


@pytest.mark.parametrize("name,params", list(scatter_cases()), ids=lambda value: value if isinstance(value, str) else "")
def test_scatter_case_builds(name, params):
    import gen_case

    case = gen_case.Case(name, params)
    case.build()
    for context in case.scatter_list:
        for run in context.runs:
            depth = context.depth if run.job.depth_enable else None
            np.testing.assert_array_equal(run.expected, scalar_scatter(context.field, run.job.phase, depth))
            assert np.any(run.expected >> 24 == 0), "a destination without a single splat checks little"
