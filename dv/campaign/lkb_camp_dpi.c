// Snapshots of the running simulation by fork(), for the recovery campaign

#include <errno.h>
#include <fcntl.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LKB_CAMP_MAX_PARKED 4096

static int results_fd = -1;
static int alive;
static int in_child;

// Children that stopped themselves to run to the end of the job later
static pid_t parked[LKB_CAMP_MAX_PARKED];
static int parked_count;

// Children still running, by process id, with the flip each one carries
#define LKB_CAMP_MAX_PENDING 4096
static pid_t pending_pid[LKB_CAMP_MAX_PENDING];
static int pending_flip[LKB_CAMP_MAX_PENDING];

static void write_line(const char* text) {
  char buffer[1024];
  int length = snprintf(buffer, sizeof buffer, "%s\n", text);
  if (length >= (int)sizeof buffer) length = sizeof buffer - 1;
  // One write per line on an O_APPEND file, so that lines of parallel runs never interleave
  if (results_fd >= 0 && write(results_fd, buffer, length) != length) {
    perror("lkb_camp: results write");
  }
}

int lkb_camp_open(const char* path) {
  results_fd = open(path, O_WRONLY | O_CREAT | O_APPEND, 0644);
  return results_fd >= 0;
}

static void reap(int options) {
  int status;
  pid_t pid = waitpid(-1, &status, options | WUNTRACED);
  if (pid <= 0) return;
  alive--;
  if (WIFSTOPPED(status)) {
    if (parked_count < LKB_CAMP_MAX_PARKED) parked[parked_count++] = pid;
    return;
  }
  for (int i = 0; i < LKB_CAMP_MAX_PENDING; i++) {
    if (pending_pid[i] != pid) continue;
    char line[128];
    if (WIFEXITED(status))
      snprintf(line, sizeof line, "exit %d %d", pending_flip[i], WEXITSTATUS(status));
    else
      snprintf(line, sizeof line, "exit %d signal%d", pending_flip[i],
               WIFSIGNALED(status) ? WTERMSIG(status) : 0);
    write_line(line);
    pending_pid[i] = 0;
    break;
  }
}

// Returns 1 in the child, 0 in the parent and -1 when fork fails. The parent
// first waits until fewer than max_alive children run.
int lkb_camp_fork(int flip, int max_alive, const char* child_log) {
  while (alive >= max_alive) reap(0);
  fflush(stdout);
  fflush(stderr);
  pid_t pid = fork();
  if (pid < 0) return -1;
  if (pid == 0) {
    in_child = 1;
    alive = 0;
    parked_count = 0;
    memset(pending_pid, 0, sizeof pending_pid);
    int log_fd = open(child_log[0] ? child_log : "/dev/null", O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (log_fd >= 0) {
      dup2(log_fd, 1);
      dup2(log_fd, 2);
      close(log_fd);
    }
    return 1;
  }
  alive++;
  for (int i = 0; i < LKB_CAMP_MAX_PENDING; i++) {
    if (pending_pid[i] != 0) continue;
    pending_pid[i] = pid;
    pending_flip[i] = flip;
    break;
  }
  return 0;
}

// The parent has finished its own job, so the parked children run now, at
// most max_alive at a time
void lkb_camp_wait_all(int max_alive) {
  while (alive > 0 || parked_count > 0) {
    while (parked_count > 0 && alive < max_alive) {
      kill(parked[--parked_count], SIGCONT);
      alive++;
    }
    reap(0);
  }
}

// A child whose run must go on to the end of the job stops here, so that it
// does not hold a slot that the parent needs for the flips still to come
void lkb_camp_park(void) {
  fflush(stdout);
  raise(SIGSTOP);
}

void lkb_camp_result(const char* text) { write_line(text); }

// A child ends here, so that no final block of the testbench runs in it
void lkb_camp_child_exit(const char* text) {
  write_line(text);
  fflush(stdout);
  _exit(0);
}

int lkb_camp_is_child(void) { return in_child; }

#ifdef __cplusplus
}
#endif
