// TEST SELECTION AND VERDICT
int tests_passed;
int tests_failed;
int tests_known;
string only_test;  // +test=NAME runs that test alone
string known_tests;  // comma-separated names of listed known issues
string known_text;  // listed known issues that failed

task automatic read_test_args();
  if (!$value$plusargs("test=%s", only_test)) only_test = "";
  if (!$value$plusargs("known=%s", known_tests)) known_tests = "";
  known_text   = "";
  tests_passed = 0;
  tests_failed = 0;
  tests_known  = 0;
endtask

function automatic bit test_selected(string name);
  return (only_test == "") || (only_test == name);
endfunction

function automatic bit is_known(string name);
  string list = {",", known_tests, ","};
  string key = {",", name, ","};
  for (int k = 0; k + key.len() <= list.len(); k++) begin
    if (list.substr(k, k + key.len() - 1) == key) return 1;
  end
  return 0;
endfunction

// The PASS line ends with the test's own figures.
function automatic void test_verdict(string name, string build, int test_seed, int test_errors,
                                     string figures);
  if (test_errors == 0) begin
    tests_passed++;
    $display("PASS %s build=%s seed=%0d %s", name, build, test_seed, figures);
  end else if (is_known(name)) begin
    tests_known++;
    known_text = {known_text, " ", name};
    $display("KNOWN %s build=%s seed=%0d errors=%0d (listed known issue)", name, build, test_seed,
             test_errors);
  end else begin
    tests_failed++;
    $display("FAIL %s build=%s seed=%0d errors=%0d", name, build, test_seed, test_errors);
  end
endfunction
