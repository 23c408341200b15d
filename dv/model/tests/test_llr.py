import numpy as np
import pytest

from ugr_model import cells
from ugr_model.llr import map_regions, quantize, region_index

ROW = (9, 5, 2, 0, -16, -12, -3, 15)


def test_region_indexes_row():
    regions = np.array([[0, 1, 2, 3], [4, 5, 6, 7]])
    assert map_regions(regions, ROW).tolist() == [[9, 5, 2, 0], [-16, -12, -3, 15]]


def test_regions_from_strobes():
    # h = 1 with one differing strobe is region 5; h = 0 with four is saturated at region 3
    hard = np.array([1, 0, 0, 1])
    strobes = [np.array([0, 1, 0, 1]), np.array([1, 1, 0, 1]),
               np.array([1, 1, 1, 1]), np.array([1, 1, 0, 1])]
    regions = cells.soft_region(hard, strobes)
    assert regions.tolist() == [5, 3, 1, 4]
    assert region_index(hard, [1, 4, 1, 0]).tolist() == regions.tolist()
    assert map_regions(regions, ROW).tolist() == [-12, 0, 5, -16]


def test_shape_is_kept():
    regions = np.random.default_rng(1).integers(0, 8, (145, 256))
    llr = map_regions(regions, ROW)
    assert llr.shape == (145, 256)
    assert np.array_equal(llr, np.array(ROW)[regions])


@pytest.mark.parametrize("row", [(0,) * 7, (0,) * 7 + (16,), (-17,) + (0,) * 7])
def test_rejects_bad_rows(row):
    with pytest.raises(ValueError):
        map_regions(np.zeros((2, 256), dtype=int), row)


def test_rejects_bad_regions():
    with pytest.raises(ValueError):
        map_regions(np.array([[8]]), ROW)


def test_quantize_rounds_and_clamps():
    assert quantize([6.2, 2.5, -0.4, -9.0, 0, 0, 0, 0], 2.0) == (12, 5, -1, -15, 0, 0, 0, 0)
