// Snapshots of the running simulation by fork(), and the run slots of the recovery campaign

#include <errno.h>
#include <fcntl.h>
#include <signal.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/file.h>
#include <sys/resource.h>
#include <sys/types.h>
#include <sys/wait.h>
#include <time.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

static int results_fd = -1;
static int alive;
static int in_child;

// Children still running, by process id, with the flip each one carries
#define LKB_CAMP_MAX_PENDING 4096
static pid_t pending_pid[LKB_CAMP_MAX_PENDING];
static int pending_flip[LKB_CAMP_MAX_PENDING];

// Run slots shared by every process of the campaign: a process simulates only
// while it holds an flock on one of the slot files
static char slot_dir[512];
static int slot_count;
static int slot_fd = -1;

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

// Every attempt opens the slot file again, because an flock belongs to the open
// file and a forked child shares its parent's
static int slot_try(void) {
  for (int i = 0; i < slot_count; i++) {
    char path[600];
    snprintf(path, sizeof path, "%s/slot%d", slot_dir, i);
    int fd = open(path, O_RDWR | O_CREAT, 0644);
    if (fd < 0) {
      perror("lkb_camp: slot file");
      exit(2);
    }
    if (flock(fd, LOCK_EX | LOCK_NB) == 0) {
      slot_fd = fd;
      return 1;
    }
    close(fd);
  }
  return 0;
}

// A parent asks ten times as often as a child, so that it gets the next free
// slot and goes on forking
static void slot_take(void) {
  if (slot_count <= 0 || slot_fd >= 0) return;
  struct timespec pause = {0, in_child ? 20000000 : 2000000};
  while (!slot_try()) nanosleep(&pause, NULL);
}

static void slot_give(void) {
  if (slot_fd < 0) return;
  flock(slot_fd, LOCK_UN);
  close(slot_fd);
  slot_fd = -1;
}

// A long run steps back now and then, so that short runs waiting for a slot
// go first. It sleeps longer than a waiting run polls before it asks again.
void lkb_camp_yield(void) {
  if (slot_count <= 0 || slot_fd < 0) return;
  slot_give();
  struct timespec pause = {0, 60000000};
  do nanosleep(&pause, NULL);
  while (!slot_try());
}

// Without a folder or with a count of zero, runs start without slots
void lkb_camp_slots(const char* dir, int count) {
  snprintf(slot_dir, sizeof slot_dir, "%s", dir);
  slot_count = dir[0] ? count : 0;
  slot_take();
}

static void reap(int options) {
  int status;
  pid_t pid = waitpid(-1, &status, options);
  if (pid <= 0) return;
  alive--;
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
// first waits until fewer than max_alive children exist, and gives up its slot
// while it waits.
int lkb_camp_fork(int flip, int max_alive, const char* child_log) {
  if (alive >= max_alive) {
    slot_give();
    while (alive >= max_alive) reap(0);
    slot_take();
  }
  while (alive > 0) {
    int before = alive;
    reap(WNOHANG);
    if (alive == before) break;
  }
  fflush(stdout);
  fflush(stderr);
  pid_t pid = fork();
  if (pid < 0) return -1;
  if (pid == 0) {
    in_child = 1;
    alive = 0;
    memset(pending_pid, 0, sizeof pending_pid);
    // Closing the inherited slot file leaves the parent's lock in place
    if (slot_fd >= 0) close(slot_fd);
    slot_fd = -1;
    int log_fd = open(child_log[0] ? child_log : "/dev/null", O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (log_fd >= 0) {
      dup2(log_fd, 1);
      dup2(log_fd, 2);
      close(log_fd);
    }
    slot_take();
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

// The parent has finished its own job and waits for its children without a slot
void lkb_camp_wait_all(void) {
  slot_give();
  while (alive > 0) reap(0);
}

void lkb_camp_result(const char* text) { write_line(text); }

// Processor time of this process alone, in seconds
double lkb_camp_cpu(void) {
  struct rusage usage;
  getrusage(RUSAGE_SELF, &usage);
  return usage.ru_utime.tv_sec + usage.ru_stime.tv_sec +
         1e-6 * (usage.ru_utime.tv_usec + usage.ru_stime.tv_usec);
}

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
