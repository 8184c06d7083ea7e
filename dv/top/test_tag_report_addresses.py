import pytest

from .runs import cases, run_top
from .test_cache_top import RELEASE as CACHE_RELEASE
from .test_cache_top import sources as cache_sources
from .test_spm_ecc import RELEASE as SPM_RELEASE
from .test_spm_top import sources as spm_sources

MODULE = "dv.top.tb_tag_report_addresses"

LINK_CASES = [
    "LoadReportAtLine",
    "StoreReportAtLine",
    "AliasLoadReportAtAlias",
    "AliasStoreReportAtAlias",
    "WriteReportAtLine",
    "ReadReportAtLine",
    "ReadFailureReply",
    "AckReportAtLine",
    "RdataAddReportAtLine",
    "RdataLandReportAtLine",
    "TransferSourceReportAtLine",
    "TransferDestinationReportAtLine",
    "DrainReportAtLine",
]

# The memory port cases run with the cached model, which expects the miss unit without queues
CACHE_TESTS = {f"Cache{name}": CACHE_RELEASE for name in LINK_CASES}
CACHE_TESTS["CacheDirectWriteReportAtLine"] = "reconfig,network,miss"
CACHE_TESTS["CacheMaintAddressReportAtLine"] = "reconfig,network,miss"
SPM_TESTS = [f"Spm{name}" for name in LINK_CASES]

# Known issues of the RTL under test, one reason each
READ_REPLY = ("a READ over an uncorrectable tag entry is answered by an RDATA whose data flits are poisoned, with "
              "neither flags.error nor flags.failure set")
KNOWN_ISSUES = {
    "CacheReadFailureReply": READ_REPLY,
    "SpmReadFailureReply": READ_REPLY,
}


@pytest.mark.parametrize("name", cases(list(CACHE_TESTS), KNOWN_ISSUES))
def test_tag_report_addresses_cache(name):
    run_top("scn_cache_top", cache_sources(), MODULE, "cache_top", 128, CACHE_TESTS[name], [name], 1)


@pytest.mark.parametrize("name", cases(SPM_TESTS, KNOWN_ISSUES))
def test_tag_report_addresses_spm(name):
    run_top("scn_spm_top", spm_sources(), MODULE, "spm_top", 512, SPM_RELEASE, [name], 1)
